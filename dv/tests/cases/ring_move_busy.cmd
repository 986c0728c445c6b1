# Ring base and size writes are refused unless the queue is drained, and change nothing
queue 0 setup sq=3 cq=3
queue 1 setup sq=3 cq=3 enable=0

# Disabled, with the doorbell rung and nothing fetched
submit q=1 k=40 f1=3 f2=10 e=132 expect=flushed
write SQ_BASE_LO(1) 0x00040000 err
write SQ_BASE_HI(1) 1 err
write SQ_SIZE(1) 2 err
write CQ_BASE_LO(1) 0x00040000 err
write CQ_BASE_HI(1) 1 err
write CQ_SIZE(1) 2 err
read SQ_SIZE(1) value=3
read CQ_SIZE(1) value=3
queue 1 flush
wait idle
poll Q_STATUS(1) mask=0x3 value=0x1
queue 1 resume

# Disabled with a job in flight, and while its completion is written
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=3
wait 600
queue 0 disable
write CQ_BASE_LO(0) 0x00040000 err
write SQ_SIZE(0) 4 err
wait idle
poll Q_STATUS(0) mask=0x1 value=0x1

# Paused with a held head, then disabled
queue 0 setup sq=3 cq=3 enable=1
queue 0 pause
submit q=0 k=48 f1=5 f2=12 e=200 expect=flushed
poll Q_STATUS(0) mask=0x4 value=0x4
queue 0 disable
read Q_STATUS(0) mask=0x1 value=0
write SQ_BASE_LO(0) 0x00040000 err
write CQ_SIZE(0) 1 err
queue 0 flush
wait idle
poll Q_STATUS(0) mask=0x7 value=0x1
queue 0 setup sq=2 cq=2 enable=1
queue 0 resume
queue 1 enable
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
