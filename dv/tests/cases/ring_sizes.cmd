# Ring sizes from 1 to 128 entries: filled, refused one past full, drained and wrapped

# One entry
queue 1 setup sq=0 cq=0 enable=0
submit q=1 count=1 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=1
write SQ_TAIL(1) 2 err
write SQ_TAIL(1) 0 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1
submit q=1 count=2 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 2 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=1 cq=1 enable=0
submit q=1 count=2 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=2
write SQ_TAIL(1) 3 err
write SQ_TAIL(1) 1 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=2
read CQ_TAIL(1) value=2
submit q=1 count=3 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 4 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=2 cq=2 enable=0
submit q=1 count=4 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=4
write SQ_TAIL(1) 5 err
write SQ_TAIL(1) 3 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=4
read CQ_TAIL(1) value=4
submit q=1 count=5 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 8 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=3 cq=3 enable=0
submit q=1 count=8 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=8
write SQ_TAIL(1) 9 err
write SQ_TAIL(1) 7 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=8
read CQ_TAIL(1) value=8
submit q=1 count=9 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 16 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=4 cq=4 enable=0
submit q=1 count=16 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=16
write SQ_TAIL(1) 17 err
write SQ_TAIL(1) 15 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=16
read CQ_TAIL(1) value=16
submit q=1 count=17 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 32 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=5 cq=5 enable=0
submit q=1 count=32 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=32
write SQ_TAIL(1) 33 err
write SQ_TAIL(1) 31 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=32
read CQ_TAIL(1) value=32
submit q=1 count=33 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 64 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=6 cq=6 enable=0
submit q=1 count=64 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=64
write SQ_TAIL(1) 65 err
write SQ_TAIL(1) 63 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=64
read CQ_TAIL(1) value=64
submit q=1 count=65 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 128 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=7 cq=7 enable=0
submit q=1 count=128 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=128
write SQ_TAIL(1) 129 err
write SQ_TAIL(1) 127 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=128
read CQ_TAIL(1) value=128
submit q=1 count=129 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# Unequal rings, with decode jobs through a one-entry completion ring and a two-entry submission ring
queue 2 setup sq=6 cq=0
queue 3 setup sq=1 cq=6
submit q=2 count=5 k=40 f1=3 f2=10 e=132 it_max=2
submit q=3 count=5 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
read SQ_HEAD(2) value=5
read CQ_TAIL(2) value=1
read SQ_HEAD(3) value=1
read CQ_TAIL(3) value=5
