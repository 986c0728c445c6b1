# Configuration and traffic away from every reset value
write IRQ_ENABLE 0x10003
queue 0 setup sq=3 cq=3
queue 1 setup sq=4 cq=2
queue 2 setup
queue 0 weight=7
queue 0 coalesce count=5 timer=40
queue 1 coalesce count=1
write CRC_POLY1 0x123457
write COLPERM0 0x1808101F
write COLPERM7 0x000F1707
write APPLY 1
write CRC_POLY2 0x5D6DCB
write COLPERM3 0x1E0E1607
write COLPERM4 0x19091106
fence siso=0-0
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
submit q=0 k=40 f1=4 f2=10 e=132 expect=invalid:3
inject cpl resp=slverr
submit q=2 k=40 f1=3 f2=10 e=132 it_max=2 expect=lost
wait idle
poll IRQ_STATUS mask=0x10002 value=0x10002
qstat check
queue 0 pause
read STATUS value=0x2 mask=0x2
irq 1

# Reset, then every register reads its reset value again
reset cycles=4
irq 0
read ID value=0x4D435444
read STATUS value=0x1
read ERROR value=0
read IRQ_STATUS value=0
read IRQ_ENABLE value=0
read CRC_POLY1 value=0x864CFB
read CRC_POLY2 value=0x800063
read LIVE_CRC_POLY1 value=0x864CFB
read LIVE_CRC_POLY2 value=0x800063
read FENCE_MASK value=0
read FENCE_ACK value=0
read PERF_BUSY value=0
read PERF_BLOCKS value=0
read PERF_IDLE_READY value=0
read PERF_IDLE_NOT_READY value=0
read PERF_IDLE_MAX value=0
read COLPERM0 value=0x18081000
read COLPERM1 value=0x1C0C1404
read COLPERM2 value=0x1A0A1202
read COLPERM3 value=0x1E0E1606
read COLPERM4 value=0x19091101
read COLPERM5 value=0x1D0D1505
read COLPERM6 value=0x1B0B1303
read COLPERM7 value=0x1F0F1707
read LIVE_COLPERM0 value=0x18081000
read LIVE_COLPERM1 value=0x1C0C1404
read LIVE_COLPERM2 value=0x1A0A1202
read LIVE_COLPERM3 value=0x1E0E1606
read LIVE_COLPERM4 value=0x19091101
read LIVE_COLPERM5 value=0x1D0D1505
read LIVE_COLPERM6 value=0x1B0B1303
read LIVE_COLPERM7 value=0x1F0F1707
each_queue read Q_CTRL(@) value=0x100
each_queue read Q_STATUS(@) value=0x1
each_queue read SQ_BASE_LO(@) value=0
each_queue read SQ_BASE_HI(@) value=0
each_queue read SQ_SIZE(@) value=0
each_queue read SQ_TAIL(@) value=0
each_queue read SQ_HEAD(@) value=0
each_queue read CQ_BASE_LO(@) value=0
each_queue read CQ_BASE_HI(@) value=0
each_queue read CQ_SIZE(@) value=0
each_queue read CQ_TAIL(@) value=0
each_queue read CQ_HEAD(@) value=0
each_queue read IRQ_COALESCE(@) value=0x1
each_queue read STAT_DONE(@) value=0
each_queue read STAT_ERROR(@) value=0
each_queue read QSTAT_OK(@) value=0
each_queue read QSTAT_CRC_FAIL(@) value=0
each_queue read QSTAT_INVALID(@) value=0
each_queue read QSTAT_BITS_LO(@) value=0
each_queue read QSTAT_ITERATIONS(@) value=0

# The live counters restarted too, and the default tables are live for the next job
qstat check
submit q=0 k=1024 f1=31 f2=64 e=3100 rv=1 crc=poly1 stop=crc it_max=4 snr=2.0
submit q=0 op=enc k=512 f1=31 f2=64 e=1600 rv=2
