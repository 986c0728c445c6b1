# Packed and whole-array blocks of both codes in turn. K = 1,544 and K = 6,144 ahead of a small block make the
# head slot wait for the array to drain, which PERF_IDLE_MAX must not count while no group of its size is free.
memory latency=100 stall=25
queue 0 setup sq=5 cq=5
queue 0 pause
submit q=0 k=1544 f1=auto e=4644 algo=logmap it_max=6
submit q=0 k=6144 f1=263 f2=480 e=18444 algo=maxlog scale=0.75 it_max=6
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 algo=logmap it_max=6
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 algo=maxlog scale=0.75 it_max=6
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/2 algo=logmap it_max=6
submit q=0 k=6120 f1=auto e=18372 algo=maxlog scale=0.75 it_max=6
submit q=0 k=40 f1=3 f2=10 e=132 algo=logmap it_max=6
submit q=0 k=large:536,small:104 f1=auto e=large:1620,small:324 algo=maxlog scale=0.75 it_max=6
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 algo=logmap it_max=6
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=2/3 algo=maxlog scale=0.75 it_max=6
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 algo=logmap it_max=6
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=maxlog scale=0.75 it_max=6
submit q=0 k=large:104,small:88 f1=auto e=large:324,small:276 algo=logmap it_max=6
perf clear
queue 0 resume
wait idle
perf report name=pack_reconfig idle_target=64 idle_max=64 drain_min=1 running_min=2
