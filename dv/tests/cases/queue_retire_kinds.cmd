# Encode, FLUSHED and ABORTED completions of other queues are written while a long decode runs
queue 0 setup sq=3 cq=3
queue 1 setup sq=3 cq=3
queue 2 setup sq=3 cq=3
queue 3 setup sq=3 cq=3
perf clear
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=12
poll PERF_BUSY above=50

# Encode jobs
submit q=1 op=enc k=1024 f1=31 f2=64 e=3200 rv=1
submit q=1 op=enc k=40 f1=3 f2=10 e=132 rv=0
wait completions=2
check_pending q=0 value=1

# A paused queue's descriptors flushed
queue 2 pause
submit q=2 count=2 k=1024 f1=31 f2=64 e=3084 expect=flushed
poll Q_STATUS(2) mask=0x4 value=0x4
queue 2 flush
wait completions=4
check_pending q=0 value=1

# A decode waiting behind the active block, aborted
submit q=3 k=2048 f1=31 f2=64 e=6156 it_max=2 expect=aborted
poll SQ_HEAD(3) value=1
wait 200
queue 3 abort
wait completions=5
check_pending q=0 value=1
check_pending q=3 value=0
wait idle
queue 2 resume
submit q=3 k=40 f1=3 f2=10 e=132 it_max=2
