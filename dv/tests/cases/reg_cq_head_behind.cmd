# CQ_HEAD moved back behind four reserved slots of a four-entry completion ring is refused
queue 0 setup sq=3 cq=2
submit q=0 count=4 k=6144 f1=263 f2=480 e=18444 it_max=2
poll SQ_HEAD(0) value=4
read CQ_TAIL(0) value=0
write CQ_HEAD(0) 7 err
read CQ_HEAD(0) value=0
wait idle
