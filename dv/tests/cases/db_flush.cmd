# Queue 1 with a two-slot completion ring and nine duo-binary descriptors is flushed while queue 0
# runs blocks of both codes
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=1
submit q=0 count=3 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 it_max=3
submit q=0 count=2 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=1 count=9 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=2/5 it_max=3 seed=500
wait 3000
queue 1 flush
wait idle
poll Q_STATUS(1) mask=0x2 value=0
queue 1 resume
submit q=1 count=2 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/2 it_max=2
submit q=0 count=2 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3 it_max=2
wait idle

# Flush of the queue that owns the array in mid half-iteration, with an LTE block of another queue in shadow
perf clear
submit q=2 count=3 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=6
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
poll PERF_BUSY above=400
check_pending q=2 value=3
check_pending q=0 value=1
queue 2 flush
wait idle
poll Q_STATUS(2) mask=0x2 value=0
queue 2 resume
submit q=2 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/3 it_max=2
