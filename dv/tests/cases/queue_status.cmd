# The block is not quiescent while a job moves data
queue 0 setup sq=4 cq=4
submit q=0 count=3 k=6144 f1=263 f2=480 e=18444 it_max=8
poll STATUS mask=0x1 value=0x0 timeout=1000

# Jobs in flight count the completion slots reserved and not yet written
poll SQ_HEAD(0) value=3
read Q_STATUS(0) mask=0xFF00 value=0x300
check_pending q=0 value=3
wait completions=1
wait 50
read Q_STATUS(0) mask=0xFF00 value=0x200
wait idle
wait 50
read Q_STATUS(0) mask=0xFF00 value=0
read STATUS value=0x1

# CQ_HEAD moves anywhere from itself up to CQ_TAIL, both included
queue 1 setup sq=4 cq=3
queue 1 hold
submit q=1 count=3 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 50
read CQ_TAIL(1) value=3
write CQ_HEAD(1) 1
write CQ_HEAD(1) 0 err
write CQ_HEAD(1) 4 err
read CQ_HEAD(1) value=1
write CQ_HEAD(1) 1
write CQ_HEAD(1) 3
read CQ_HEAD(1) value=3
queue 1 release
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
