# Abort of a job in bit selection while the next one waits to copy into the matrices
memory latency=100
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
submit q=0 op=enc k=6144 f1=263 f2=480 e=200000 tag=200
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=2 tag=201
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=2
enc wait_output tag=200 bytes=16384
enc expect_abort tags=200-201
queue 0 abort
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=1 tag=202
wait idle
