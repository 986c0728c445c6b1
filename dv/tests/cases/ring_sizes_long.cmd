# Ring sizes from 256 to 4,096 entries, as in ring_sizes, up to the 13-bit index with its wrap bit

# 256 entries
queue 1 setup sq=8 cq=8 enable=0
submit q=1 count=256 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=256
write SQ_TAIL(1) 257 err
write SQ_TAIL(1) 255 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=256
read CQ_TAIL(1) value=256
submit q=1 count=257 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 512 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=9 cq=9 enable=0
submit q=1 count=512 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=512
write SQ_TAIL(1) 513 err
write SQ_TAIL(1) 511 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=512
read CQ_TAIL(1) value=512
submit q=1 count=513 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 1,024 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=10 cq=10 enable=0
submit q=1 count=1024 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=1024
write SQ_TAIL(1) 1025 err
write SQ_TAIL(1) 1023 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=1024
read CQ_TAIL(1) value=1024
submit q=1 count=1025 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 2,048 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=11 cq=11 enable=0
submit q=1 count=2048 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=2048
write SQ_TAIL(1) 2049 err
write SQ_TAIL(1) 2047 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=2048
read CQ_TAIL(1) value=2048
submit q=1 count=2049 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# 4,096 entries
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=12 cq=12 enable=0
submit q=1 count=4096 op=2 k=40 e=132 expect=invalid:1
read SQ_TAIL(1) value=4096
write SQ_TAIL(1) 4097 err
write SQ_TAIL(1) 4095 err
write CQ_HEAD(1) 1 err
queue 1 enable
wait idle
read SQ_HEAD(1) value=4096
read CQ_TAIL(1) value=4096
submit q=1 count=4097 op=2 k=40 e=132 expect=invalid:1
wait idle
read SQ_HEAD(1) value=1
read CQ_TAIL(1) value=1

# A full 4,096-entry submission ring behind a one-entry completion ring
queue 2 setup sq=12 cq=0 enable=0
submit q=2 count=4096 op=2 k=40 e=132 expect=invalid:1
write SQ_TAIL(2) 4097 err
queue 2 enable
wait idle
read SQ_HEAD(2) value=4096
read CQ_TAIL(2) value=0
