# Four queues kept eligible with weights 1 to 4, each with work for the same number of turns
queue 0 setup sq=5 cq=4
queue 1 setup sq=5 cq=4
queue 2 setup sq=5 cq=4
queue 3 setup sq=5 cq=4
queue 0 weight=1
queue 1 weight=2
queue 2 weight=3
queue 3 weight=4
queue 0 pause
queue 1 pause
queue 2 pause
queue 3 pause
submit q=0 count=8 k=512 f1=auto e=1548 it_max=2 seed=100
submit q=1 count=16 k=512 f1=auto e=1548 it_max=2 seed=200
submit q=2 count=24 k=512 f1=auto e=1548 it_max=2 seed=300
submit q=3 count=32 k=512 f1=auto e=1548 it_max=2 seed=400
queue 0 resume
queue 1 resume
queue 2 resume
queue 3 resume
wait idle
grant_order queues=0,1,2,3 weights=1,2,3,4 skip=24

# Mixed sizes and an INVALID head between valid ones
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=2
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
submit q=1 k=40 f1=4 f2=10 e=132 expect=invalid:3
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=2
submit q=2 k=2048 f1=31 f2=64 e=6156 it_max=2
submit q=3 k=512 f1=31 f2=64 e=1548 it_max=2
