# A submission ring write clears only the submission indices, a completion ring write only the
# completion indices, on a drained queue and with the value it already holds
queue 0 setup sq=3 cq=3
submit q=0 count=5 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 100
queue 0 disable
poll Q_STATUS(0) mask=0x1 value=0x1
read CQ_HEAD(0) value=5
write SQ_BASE_HI(0) 0
read SQ_HEAD(0) value=0
read SQ_TAIL(0) value=0
read CQ_TAIL(0) value=5
read CQ_HEAD(0) value=5
write CQ_SIZE(0) 3
read CQ_TAIL(0) value=0
read CQ_HEAD(0) value=0
read SQ_HEAD(0) value=0

# The same with SQ_SIZE and CQ_BASE_LO after more traffic
queue 0 setup sq=3 cq=3 enable=1
submit q=0 count=3 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 100
queue 0 disable
poll Q_STATUS(0) mask=0x1 value=0x1
write CQ_BASE_HI(0) 0
read CQ_TAIL(0) value=0
read CQ_HEAD(0) value=0
read SQ_HEAD(0) value=3
read SQ_TAIL(0) value=3
write SQ_SIZE(0) 3
read SQ_HEAD(0) value=0
read SQ_TAIL(0) value=0

# Back in use from fresh rings
queue 0 setup sq=3 cq=3 enable=1
submit q=0 count=2 k=40 f1=3 f2=10 e=132 it_max=2
