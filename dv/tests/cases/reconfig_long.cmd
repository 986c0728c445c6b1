memory latency=100 stall=25
queue 0 setup sq=6 cq=6
queue 0 pause
submit q=0 k=40 f1=3 f2=10 e=132 it_max=6
submit q=0 k=64 f1=auto e=204 algo=maxlog scale=0.75 it_max=6
submit q=0 k=120 f1=auto e=372 it_max=6
submit q=0 k=512 f1=auto e=1548 algo=maxlog scale=0.75 it_max=6
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=6
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=maxlog scale=0.75 it_max=6
submit q=0 k=4096 f1=auto e=12300 it_max=6
submit q=0 k=6040 f1=auto e=18132 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6104 f1=auto e=18324 it_max=6
submit q=0 k=6120 f1=auto e=18372 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6136 f1=auto e=18420 it_max=6
submit q=0 k=6144 f1=263 f2=480 e=18444 algo=maxlog scale=0.75 it_max=6
submit q=0 k=6136 f1=auto e=18420 it_max=6 seed=9
submit q=0 k=6120 f1=auto e=18372 algo=maxlog scale=0.75 it_max=6 seed=9
submit q=0 k=6104 f1=auto e=18324 it_max=6 seed=9
submit q=0 k=6040 f1=auto e=18132 algo=maxlog scale=0.75 it_max=6 seed=9
submit q=0 k=4096 f1=auto e=12300 it_max=6 seed=9
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=maxlog scale=0.75 it_max=6 seed=9
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=6 seed=9
submit q=0 k=512 f1=auto e=1548 algo=maxlog scale=0.75 it_max=6 seed=9
submit q=0 k=120 f1=auto e=372 it_max=6 seed=9
submit q=0 k=64 f1=auto e=204 algo=maxlog scale=0.75 it_max=6 seed=9
submit q=0 k=40 f1=3 f2=10 e=132 it_max=6 seed=9
perf clear
queue 0 resume
wait idle
perf report name=reconfig_long idle_target=64 idle_max=64
