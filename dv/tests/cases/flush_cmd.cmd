# Q_CMD with both bits set flushes a paused queue's held head and the descriptors behind it
queue 0 setup sq=3 cq=3
queue 0 pause
submit q=0 count=3 k=40 f1=3 f2=10 e=132 expect=flushed
poll Q_STATUS(0) mask=0x4 value=0x4
queue 0 flush value=3
wait idle
poll Q_STATUS(0) mask=0x2 value=0
read Q_CTRL(0) mask=0x3 value=0x3
read SQ_HEAD(0) value=3

# The same on a running queue, which stays paused after the flush and accepts nothing until resumed
queue 1 setup sq=3 cq=3
submit q=1 count=4 k=1024 f1=31 f2=64 e=3084 it_max=3
wait 800
queue 1 flush value=3
wait idle
poll Q_STATUS(1) mask=0x2 value=0
read Q_CTRL(1) mask=0x3 value=0x3
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
wait 2000
check_pending q=1 value=1
read SQ_HEAD(1) value=4
queue 1 resume
wait idle
read SQ_HEAD(1) value=5

# Flush of an empty queue writes no record and leaves the queue paused
queue 2 setup sq=3 cq=3
queue 2 flush
poll Q_STATUS(2) mask=0x2 value=0
read Q_CTRL(2) mask=0x3 value=0x3
read CQ_TAIL(2) value=0
submit q=2 k=40 f1=3 f2=10 e=132 it_max=2
wait 1500
check_pending q=2 value=1
queue 2 resume
wait idle
read CQ_TAIL(2) value=1

# Abort of an empty queue changes nothing
queue 3 setup sq=3 cq=3
queue 3 abort
read Q_CTRL(3) mask=0x3 value=0x1
read Q_STATUS(3) mask=0xE value=0
submit q=3 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
read CQ_TAIL(3) value=1
