# Mixed sequence: K, f1, f2, algorithm and P change at every block
memory latency=100 stall=25
queue 0 setup sq=5 cq=5
queue 0 pause
submit q=0 k=40 f1=3 f2=10 e=132 algo=logmap it_max=6
submit q=0 k=6144 f1=263 f2=480 e=18444 algo=maxlog scale=0.75 it_max=6
submit q=0 k=512 f1=auto e=1548 algo=logmap it_max=6
submit q=0 k=6120 f1=auto e=18372 algo=maxlog scale=0.75 it_max=6
submit q=0 k=1024 f1=31 f2=64 e=3084 algo=logmap it_max=6
submit q=0 k=6104 f1=auto e=18324 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6136 f1=auto e=18420 algo=logmap it_max=6
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6040 f1=auto e=18132 algo=logmap it_max=6
submit q=0 k=64 f1=auto e=204 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6144 f1=263 f2=480 e=18444 algo=logmap it_max=6
submit q=0 k=40 f1=3 f2=10 e=132 algo=maxlog scale=0.75 it_max=6
perf clear
queue 0 resume
wait idle
perf report name=reconfig idle_target=64 idle_max=64

# Two long blocks with two short ones between them, counted from inside the first decode.
# The second long block must load while the first decodes, so no boundary waits for its fill.
queue 0 pause
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=6
submit q=0 k=40 f1=3 f2=10 e=132 it_max=6
submit q=0 k=40 f1=3 f2=10 e=132 it_max=6
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=6 seed=9
perf clear
queue 0 resume
poll PERF_BUSY above=300
perf clear
wait idle
perf report name=reconfig_pair idle_max=64 not_ready_max=64
