memory latency=100 stall=25
queue 0 setup sq=4 cq=2
queue 1 setup sq=4 cq=3
queue 2 setup sq=6 cq=6
queue 3 setup sq=3 cq=1
queue 1 weight=3
queue 2 weight=15
submit q=0 count=20 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=1 count=20 k=512 f1=auto e=1548 it_max=3
submit q=2 count=20 k=40 f1=3 f2=10 e=132 it_max=3
submit q=3 count=20 k=2048 f1=31 f2=64 e=6156 it_max=2 harq=store
