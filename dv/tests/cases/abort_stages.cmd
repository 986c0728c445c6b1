# Abort reaching a job at each stage, with the victim queue's next job and the other queues bit-exact
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
queue 2 setup sq=4 cq=4

# Waiting in the job table, behind blocks that hold the code block pool
submit q=0 count=4 k=6144 f1=263 f2=480 e=18444 it_max=4
submit q=2 count=2 k=1024 f1=31 f2=64 e=3084 it_max=3 expect=aborted
wait 600
read SQ_HEAD(2) value=2
check_pending q=0 value=4
queue 2 abort
submit q=2 k=512 f1=31 f2=64 e=1548 it_max=2
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=3
wait idle

# In rate recovery, once HARQ-out writing has begun
memory latency=100
submit q=2 k=6144 f1=263 f2=480 e=18444 harq=store it_max=4 expect=aborted partial=1
wait harq_out_bytes=1024
queue 2 abort
submit q=2 k=1024 f1=31 f2=64 e=3084 harq=store it_max=3
submit q=1 k=512 f1=31 f2=64 e=1548 it_max=2
wait idle
memory latency=30

# In a shadow slot while a long block of another queue is active
perf clear
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=8
poll PERF_BUSY above=100
submit q=2 k=1024 f1=31 f2=64 e=3084 it_max=3 expect=aborted
wait 1500
check_pending q=0 value=1
queue 2 abort
submit q=2 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
wait idle

# Active on the array with the next context in shadow
perf clear
submit q=2 k=6144 f1=263 f2=480 e=18444 it_max=15 expect=aborted
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
poll PERF_BUSY above=400
check_pending q=0 value=1
queue 2 abort
submit q=2 k=512 f1=31 f2=64 e=1548 it_max=2
submit q=1 k=2048 f1=31 f2=64 e=6156 it_max=2
wait idle

# Retiring: the output write has begun, so the job completes normally
submit q=2 k=6144 f1=263 f2=480 e=18444 harq=store it_max=2 expect=retire
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
wait out_bytes=1
queue 2 abort
submit q=2 k=512 f1=31 f2=64 e=1548 it_max=2
