# PERF_CYCLES restarts at the clear
perf clear
read PERF_CYCLES value=0 mask=0xFFFFFF00
read PERF_BUSY value=0

# Encode jobs and INVALID records leave the array counters alone
queue 0 setup
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=0
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=1
submit q=0 op=enc k=40 f1=3 f2=10 e=132 rv=2
submit q=0 k=40 f1=4 f2=10 e=132 expect=invalid:3
wait idle
read PERF_BUSY value=0
read PERF_BLOCKS value=0
read PERF_IDLE_READY value=0
read PERF_IDLE_MAX value=0

# Two decode blocks count as two
submit q=0 count=2 k=1024 f1=31 f2=64 e=3084 it_max=2
wait idle
read PERF_BLOCKS value=2
poll PERF_BUSY above=0 timeout=0

# Fence bits above the engines are ignored, and an engine leaves FENCE_ACK when it is unfenced
write FENCE_SET 0xFFFF0000 strb=0xC
read FENCE_MASK value=0
write FENCE_SET 0xFFFFFFFF err
read FENCE_MASK value=0
fence siso=1-1 wait_ack=1
read FENCE_ACK value=0x2
unfence siso=1-1
read FENCE_MASK value=0
read FENCE_ACK value=0
