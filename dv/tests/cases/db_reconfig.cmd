# LTE and duo-binary blocks alternating back to back: code, size, interleaver, algorithm and P change
# at every boundary
memory latency=100 stall=25
queue 0 setup sq=5 cq=5
queue 0 pause
submit q=0 k=6144 f1=263 f2=480 e=18444 algo=logmap it_max=6
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 algo=maxlog scale=0.75 it_max=6
submit q=0 k=40 f1=3 f2=10 e=132 algo=logmap it_max=6
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/5 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6120 f1=auto e=18372 algo=logmap it_max=6
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/2 algo=maxlog scale=0.75 it_max=6
submit q=0 k=1024 f1=31 f2=64 e=3084 algo=logmap it_max=6
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=2/3 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6144 f1=263 f2=480 e=18444 algo=logmap it_max=6 seed=9
submit q=0 code=db n=2368 p0=53 p1=66 p2=24 p3=2 rate=3/4 algo=maxlog scale=0.75 it_max=6
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=4/5 algo=logmap it_max=6
submit q=0 k=512 f1=auto e=1548 algo=maxlog scale=0.75 it_max=6
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=6/7 algo=logmap it_max=6
perf clear
queue 0 resume
wait idle
perf report name=db_reconfig idle_target=64 idle_max=64

# Two long duo-binary blocks with two short ones of both codes between them, counted from inside the
# first decode. The second long block must load while the first decodes.
queue 0 pause
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=6
submit q=0 k=40 f1=3 f2=10 e=132 it_max=6
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3 it_max=6
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=6 seed=9
perf clear
queue 0 resume
poll PERF_BUSY above=300
perf clear
wait idle
perf report name=db_reconfig_pair idle_max=64 not_ready_max=64
