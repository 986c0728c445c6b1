# An enabled queue is never drained
queue 0 setup sq=3 cq=3
write SQ_BASE_LO(0) 0x00040000 err
write SQ_SIZE(0) 2 err
write CQ_BASE_LO(0) 0x00040000 err
write CQ_SIZE(0) 2 err

# A disabled queue with a job in flight is not drained either
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=3
wait 400
queue 0 disable
write CQ_SIZE(0) 3 err
wait idle
poll Q_STATUS(0) mask=0x1 value=0x1
queue 0 setup sq=3 cq=3 enable=0

# A paused queue holds a prefetched head, which a flush must drop before the ring moves
queue 0 enable
queue 0 pause
submit q=0 k=40 f1=3 f2=10 e=132 tag=0x0BAD expect=flushed
poll Q_STATUS(0) mask=0x4 value=0x4
queue 0 disable
write SQ_BASE_LO(0) 0x00040000 err
queue 0 enable
queue 0 flush
wait idle
poll Q_STATUS(0) mask=0x2 value=0x0
queue 0 disable
poll Q_STATUS(0) mask=0x7 value=0x1
queue 0 setup sq=3 cq=3 enable=1
queue 0 resume
submit q=0 k=48 f1=5 f2=12 e=200 tag=0x600D
wait idle
read Q_STATUS(0) value=0x0 mask=0xFF06
