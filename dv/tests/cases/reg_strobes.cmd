# W1C status bit, written with and without its byte
write IRQ_ENABLE 0
queue 0 setup sq=3 cq=3
queue 1 setup sq=3 cq=3
queue 0 coalesce count=1
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=1000
write IRQ_STATUS 0x1 strb=0xE
read IRQ_STATUS value=0x1 mask=0x1
write IRQ_STATUS 0xFFFFFFFF strb=0x1
read IRQ_STATUS value=0

# APPLY with byte 0 off keeps the staged polynomial staged, also for the next job
write CRC_POLY2 0x5D6DCB
write APPLY 0xFFFFFFFF strb=0xE
read LIVE_CRC_POLY2 value=0x800063
submit q=0 k=512 f1=31 f2=64 e=1548 crc=poly2 stop=crc it_max=3 snr=2.5
wait idle
write APPLY 1 strb=0x1
read LIVE_CRC_POLY2 value=0x5D6DCB
submit q=0 k=512 f1=31 f2=64 e=1548 crc=poly2 stop=crc it_max=3 snr=2.5
wait idle

# PERF_CTRL clears only through byte 0
perf clear
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
submit q=0 op=enc k=40 f1=3 f2=10 e=132
submit q=0 k=40 f1=4 f2=10 e=132 expect=invalid:3
wait idle
read PERF_BLOCKS value=1
write PERF_CTRL 0xFFFFFFFF strb=0xE
read PERF_BLOCKS value=1
write PERF_CTRL 1 strb=0x1
read PERF_BLOCKS value=0

# Fence set and clear through their strobes
write FENCE_SET 0x3 strb=0xE
read FENCE_MASK value=0
write FENCE_SET 0x3 strb=0x1
read FENCE_MASK value=0x3
write FENCE_CLEAR 0x3 strb=0x2
read FENCE_MASK value=0x3
write FENCE_CLEAR 0xFFFFFFFF strb=0x1
read FENCE_MASK value=0

# Q_CMD without byte 0 neither flushes a held head nor aborts a running job
queue 1 pause
submit q=1 count=2 k=40 f1=3 f2=10 e=132 it_max=2
poll Q_STATUS(1) mask=0x4 value=0x4
write Q_CMD(1) 0x3 strb=0xE
read Q_STATUS(1) mask=0x2 value=0
queue 1 resume
submit q=1 k=6144 f1=263 f2=480 e=18444 it_max=3
poll SQ_HEAD(1) value=3
wait 1500
write Q_CMD(1) 0x3 strb=0xE
wait idle

# QSTAT_CTRL without byte 0 takes no snapshot and clears nothing
qstat check q=1
read QSTAT_OK(1) value=3
submit q=1 k=40 f1=3 f2=10 e=132 noiseless=1 it_max=2
wait idle
write QSTAT_CTRL(1) 0x3 strb=0xE
read QSTAT_OK(1) value=3
qstat check q=1
read QSTAT_OK(1) value=4

# Doorbells merge the written bytes into the index, so these writes leave it where it is
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=3 cq=3 enable=0
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
write SQ_TAIL(1) 0x2 strb=0x2
read SQ_TAIL(1) value=1
queue 1 enable
wait idle
wait 100
read CQ_HEAD(1) value=1
write CQ_HEAD(1) 0x0 strb=0x2
read CQ_HEAD(1) value=1
