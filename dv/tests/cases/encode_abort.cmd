# Abort and flush of a queue of encode jobs, with a decode queue and another encode queue beside
memory latency=100 stall=25
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
queue 2 setup sq=4 cq=4
submit q=1 count=3 k=2048 f1=31 f2=64 e=6156 it_max=3
submit q=2 count=4 op=enc k=1024 f1=31 f2=64 e=3200 rv=1

# A long job aborted right after acceptance cannot have written its output, and a job after the abort runs
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 tag=100
poll SQ_HEAD(0) value=1
enc expect_abort tags=100
queue 0 abort
submit q=0 op=enc k=512 f1=31 f2=64 e=1548 tag=101

# A job whose output is completely written completes normally
submit q=0 op=enc k=40 f1=3 f2=10 e=132 tag=102
enc wait_output tag=102
queue 0 abort
wait idle

# Abort in the middle of a long job's output
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=3 tag=103
enc wait_output tag=103 bytes=1000
queue 0 abort
wait idle

# Abort with jobs at every stage
submit q=0 count=4 op=enc k=2048 f1=31 f2=64 e=6200 rv=2
submit q=2 count=2 op=enc k=1024 f1=31 f2=64 e=3200 rv=3
wait 400
queue 0 abort
wait idle
submit q=0 count=4 op=enc k=2048 f1=31 f2=64 e=6200 rv=1
wait 1500
queue 0 abort
wait idle

# Flush with some jobs accepted and the rest FLUSHED
queue 0 pause
submit q=0 count=6 op=enc k=2048 f1=31 f2=64 e=6200 rv=2
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=2
queue 0 resume
wait 300
queue 0 flush
wait idle
poll Q_STATUS(0) mask=0x2 value=0
queue 0 resume
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=0
