# The largest weight against a weight of 0, which counts as 1
queue 0 setup sq=7 cq=7
queue 1 setup sq=7 cq=7
queue 0 weight=15
queue 1 weight=0
queue 0 pause
queue 1 pause
submit q=0 count=100 k=512 f1=auto e=1548 it_max=2 seed=700
submit q=1 count=12 k=512 f1=auto e=1548 it_max=2 seed=800
queue 0 resume
queue 1 resume
wait idle
grant_order queues=0,1 weights=15,1 skip=24
