# Queue 1 with a two-slot completion ring and nine descriptors is flushed while queue 0 runs on
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=1
submit q=0 count=6 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=1 count=9 k=1024 f1=31 f2=64 e=3084 it_max=3 seed=500
wait 3000
queue 1 flush
wait idle
poll Q_STATUS(1) mask=0x2 value=0
queue 1 resume
submit q=1 count=2 k=512 f1=31 f2=64 e=1548 it_max=2
submit q=0 count=2 k=512 f1=31 f2=64 e=1548 it_max=2

# Abort of the queue that owns the array, with the next context in shadow
submit q=2 count=3 k=6144 f1=263 f2=480 e=18444 harq=store it_max=6
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
wait 2500
queue 2 abort
wait idle
submit q=2 k=512 f1=31 f2=64 e=1548 it_max=2
