# Identification and global reset values
read ID value=0x4D435444
read VERSION value=0x00010000
read BUILD value=build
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

# LTE column permutation, staged and live
read COLPERM0 value=0x18081000
read COLPERM1 value=0x1C0C1404
read COLPERM2 value=0x1A0A1202
read COLPERM3 value=0x1E0E1606
read COLPERM4 value=0x19091101
read COLPERM5 value=0x1D0D1505
read COLPERM6 value=0x1B0B1303
read COLPERM7 value=0x1F0F1707
read LIVE_COLPERM0 value=0x18081000
read LIVE_COLPERM3 value=0x1E0E1606
read LIVE_COLPERM7 value=0x1F0F1707

# Queue reset values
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
each_queue read QSTAT_FETCH_ERROR(@) value=0
each_queue read QSTAT_DMA_ERROR(@) value=0
each_queue read QSTAT_ABORTED(@) value=0
each_queue read QSTAT_FLUSHED(@) value=0
each_queue read QSTAT_BITS_LO(@) value=0
each_queue read QSTAT_BITS_HI(@) value=0
each_queue read QSTAT_ITERATIONS(@) value=0
each_queue read QSTAT_EARLY_STOP(@) value=0

# Write-only registers read as 0
read APPLY value=0
read FENCE_SET value=0
read FENCE_CLEAR value=0
read PERF_CTRL value=0
each_queue read Q_CMD(@) value=0
each_queue read QSTAT_CTRL(@) value=0

# Writes to read-only registers are refused and change nothing
write ID 0x12345678 err
write VERSION 0 err
write BUILD 0 err
write STATUS 0 err
write LIVE_CRC_POLY1 0 err
write LIVE_CRC_POLY2 0 err
write LIVE_COLPERM0 0 err
write FENCE_MASK 1 err
write FENCE_ACK 1 err
write PERF_CYCLES 0 err
write PERF_BLOCKS 5 err
write PERF_IDLE_MAX 1 err
each_queue write Q_STATUS(@) 0 err
each_queue write SQ_HEAD(@) 1 err
each_queue write CQ_TAIL(@) 1 err
each_queue write STAT_DONE(@) 1 err
each_queue write STAT_ERROR(@) 1 err
each_queue write QSTAT_OK(@) 1 err
each_queue write QSTAT_BITS_HI(@) 1 err
each_queue write QSTAT_EARLY_STOP(@) 1 err
read ID value=0x4D435444
read LIVE_CRC_POLY1 value=0x864CFB
read LIVE_COLPERM0 value=0x18081000
read FENCE_MASK value=0
each_queue read SQ_HEAD(@) value=0
each_queue read CQ_TAIL(@) value=0

# Unmapped addresses
read 0x01C err
write 0x01C 1 err
read 0x02C err
read 0x03C err
read 0x0B0 err
write 0x0B0 1 err
read 0x0E8 err
read 0x0FC err
read Q_CTRL(end) err
write Q_CTRL(end) 1 err
read SQ_TAIL(end) err
read QSTAT_OK(end) err
write QSTAT_CTRL(end) 1 err
read 0x430 err
read 0xFFC err
write 0xFFC 0 err

# W1C registers with nothing pending stay clear
write ERROR 0xFFFFFFFF
write IRQ_STATUS 0xFFFFFFFF
read ERROR value=0
read IRQ_STATUS value=0

# Byte strobes on RW registers
write IRQ_ENABLE 0xFFFFFFFF strb=0x1
read IRQ_ENABLE value=0xF mask=0x1000F
write IRQ_ENABLE 0xFFFFFFFF strb=0x4
read IRQ_ENABLE value=0x1000F mask=0x1000F
write IRQ_ENABLE 0 strb=0x1
read IRQ_ENABLE value=0x10000 mask=0x1000F
write IRQ_ENABLE 0
write CRC_POLY1 0x00FFFFFF strb=0x2
read CRC_POLY1 value=0x86FFFB
read LIVE_CRC_POLY1 value=0x864CFB
write CRC_POLY1 0x864CFB
write COLPERM1 0xFFFFFF1F strb=0x1
read COLPERM1 value=0x1C0C141F
write COLPERM1 0x1C0C1404
write Q_CTRL(0) 0x00000500 strb=0x2
read Q_CTRL(0) value=0x500
write Q_CTRL(0) 0xFFFF0000 strb=0xC
read Q_CTRL(0) value=0x500

# Weight 0 and coalescing count 0 read as 1
write Q_CTRL(1) 0x0
read Q_CTRL(1) value=0x100
write IRQ_COALESCE(1) 0x00200000
read IRQ_COALESCE(1) value=0x00200001
write IRQ_COALESCE(1) 0x1

# Ring registers of a drained queue keep their implemented bits
write SQ_BASE_LO(2) 0xFFFFFFFF
read SQ_BASE_LO(2) value=0xFFFFFFC0
write SQ_BASE_HI(2) 0xFFFFFFFF
read SQ_BASE_HI(2) value=0xFF
write CQ_BASE_LO(2) 0xFFFFFFFF
read CQ_BASE_LO(2) value=0xFFFFFFF0
write CQ_BASE_HI(2) 0x1FF
read CQ_BASE_HI(2) value=0xFF
write SQ_SIZE(2) 12
read SQ_SIZE(2) value=12
write CQ_SIZE(2) 7
read CQ_SIZE(2) value=7

# APPLY of the unchanged tables keeps them live
write APPLY 1
read LIVE_CRC_POLY2 value=0x800063
read LIVE_COLPERM5 value=0x1D0D1505

# Fencing every engine is refused
fence siso=all err
read FENCE_MASK value=0
