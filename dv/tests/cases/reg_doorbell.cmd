# Four-entry ring on a disabled queue
queue 0 setup sq=2 cq=3 enable=0
write SQ_TAIL(0) 8 err
write SQ_TAIL(0) 9 err
write SQ_TAIL(0) 5 err
read SQ_TAIL(0) value=0
write CQ_HEAD(0) 1 err
write CQ_HEAD(0) 16 err
read CQ_HEAD(0) value=0

# Fill the ring completely: full is head and tail apart in the wrap bit alone
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2 count=4
read SQ_TAIL(0) value=4
read SQ_HEAD(0) value=0
write SQ_TAIL(0) 5 err
read SQ_TAIL(0) value=4

# Doorbells move forward only, and rewriting the current value is allowed
write SQ_TAIL(0) 3 err
write SQ_TAIL(0) 4
read SQ_TAIL(0) value=4
queue 0 enable
wait idle
read SQ_HEAD(0) value=4
read CQ_TAIL(0) value=4
wait 100
read CQ_HEAD(0) value=4
write CQ_HEAD(0) 3 err
write CQ_HEAD(0) 4
read CQ_HEAD(0) value=4

# Past the consumer index, then the indices wrap
write SQ_TAIL(0) 1 err
submit q=0 k=64 f1=auto e=300 it_max=2 count=10
wait idle
read SQ_HEAD(0) value=6

# A head held by a paused queue still counts as posted, so the doorbell cannot
# move back onto it
queue 0 pause
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
poll Q_STATUS(0) mask=0x4 value=0x4
write SQ_TAIL(0) 6 err
read SQ_TAIL(0) value=7
queue 0 resume
wait idle
read SQ_HEAD(0) value=7
