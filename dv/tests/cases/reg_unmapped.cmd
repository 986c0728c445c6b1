# Holes of the global map
read 0x030 err
write 0x030 1 err
read 0x034 err
read 0x038 err
write 0x03C 1 err
read 0x068 err
write 0x068 1 err
read 0x07C err
write 0x07C 1 err
read 0x0B4 err
read 0x0B8 err
write 0x0BC 1 err
read 0x0EC err
write 0x0F0 1 err

# Past the queues and past the statistics, in both builds
read 0x300 err
write 0x300 1 err
read 0x3FC err
write 0x3FC 1 err
read 0x600 err
write 0x600 1 err
read 0x7FC err
read 0x800 err
write 0xA04 1 err
read 0xC00 err
read 0xE3C err

# The last four words of every queue's statistics block
read 0x430 err
read 0x474 err
write 0x478 1 err
read 0x4BC err
read 0x4F0 err
write 0x4F4 1 err
read 0x4F8 err
read 0x4FC err

# None of the refused writes reached a register they might alias
read CRC_POLY1 value=0x864CFB
read CRC_POLY2 value=0x800063
read LIVE_CRC_POLY1 value=0x864CFB
read FENCE_MASK value=0
read IRQ_ENABLE value=0
write Q_CTRL(end) 0x3 err
write SQ_BASE_LO(end) 0x1000 err
write IRQ_COALESCE(end) 0x7 err
read Q_CTRL(0) value=0x100
read SQ_BASE_LO(0) value=0
read IRQ_COALESCE(0) value=0x1

# Writes to the read-only statistics and counters
each_queue write QSTAT_CRC_FAIL(@) 1 err
each_queue write QSTAT_INVALID(@) 1 err
each_queue write QSTAT_FETCH_ERROR(@) 1 err
each_queue write QSTAT_DMA_ERROR(@) 1 err
each_queue write QSTAT_ABORTED(@) 1 err
each_queue write QSTAT_FLUSHED(@) 1 err
each_queue write QSTAT_BITS_LO(@) 1 err
each_queue write QSTAT_ITERATIONS(@) 1 err
write PERF_BUSY 1 err
write PERF_IDLE_READY 1 err
write PERF_IDLE_NOT_READY 1 err
write PERF_ENGINE_BUSY 1 err
write PERF_RUNNING_MAX 1 err
write PERF_DRAIN_WAIT 1 err
write LIVE_COLPERM7 0 err
read LIVE_COLPERM7 value=0x1F0F1707
each_queue read QSTAT_CRC_FAIL(@) value=0
each_queue read QSTAT_BITS_LO(@) value=0

# Ring sizes above 12 are refused and leave the size as it was
each_queue write SQ_SIZE(@) 13 err
each_queue write CQ_SIZE(@) 15 err
each_queue read SQ_SIZE(@) value=0
each_queue read CQ_SIZE(@) value=0
write SQ_SIZE(1) 12
write SQ_SIZE(1) 13 err
read SQ_SIZE(1) value=12
write CQ_SIZE(1) 3
write CQ_SIZE(1) 14 err
read CQ_SIZE(1) value=3

# Interrupt bits of queues the build does not have read as 0
write IRQ_ENABLE 0xFFFFFFFF
read IRQ_ENABLE value=large:0x100FF,small:0x1000F
write IRQ_ENABLE 0
write IRQ_STATUS 0xFFFFFFFF
read IRQ_STATUS value=0
