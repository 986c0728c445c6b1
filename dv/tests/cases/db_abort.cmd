# Abort reaching a duo-binary job at each stage, with the victim queue's next job and the other
# queues bit-exact
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
queue 2 setup sq=4 cq=4

# Active on the array in mid half-iteration, with an LTE block in shadow
perf clear
submit q=2 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=15 expect=aborted
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
poll PERF_BUSY above=400
check_pending q=0 value=1
queue 2 abort
submit q=2 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 it_max=2
submit q=1 k=2048 f1=31 f2=64 e=6156 it_max=2
submit q=1 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=2/5 it_max=2
wait idle

# In a shadow slot while a long LTE block of another queue is active
perf clear
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=8
poll PERF_BUSY above=100
submit q=2 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/2 it_max=3 expect=aborted
wait 1500
check_pending q=0 value=1
queue 2 abort
submit q=2 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 it_max=3
submit q=1 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/3 it_max=2
wait idle

# Active with a duo-binary block of another queue in shadow, which must run on unchanged
perf clear
submit q=2 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=15 expect=aborted
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=2/5 it_max=3
poll PERF_BUSY above=400
queue 2 abort
submit q=2 k=512 f1=31 f2=64 e=1548 it_max=2
wait idle

# In rate recovery, once its LLR reads have begun behind a slow memory
memory latency=100
submit q=2 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=4
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
wait read_beats=40 id=1 timeout=20000
queue 2 abort
submit q=2 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3 it_max=2
submit q=1 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=6/7 it_max=2
wait idle
memory latency=30

# Retiring: the output write has begun, so the job completes normally
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 it_max=3
submit q=2 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=2 expect=retire
wait out_bytes=1
queue 2 abort
submit q=2 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/3 it_max=2
wait idle

# Encode jobs: aborted right after acceptance, with the output complete, and in mid output
submit q=3 op=enc code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 tag=100
poll SQ_HEAD(3) value=1
enc expect_abort tags=100
queue 3 abort
submit q=3 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/5 tag=101
submit q=3 op=enc code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/2 tag=102
enc wait_output tag=102
queue 3 abort
wait idle
submit q=3 op=enc code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 tag=103
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=2
enc wait_output tag=103 bytes=300
queue 3 abort
submit q=3 op=enc code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=6/7 tag=104
