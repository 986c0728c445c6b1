# Buffers freed under a running job must fail the memory checks
queue 0 setup sq=4 cq=4
expect_error descriptor read
expect_error LLR read
expect_error write to
submit q=0 k=512 f1=31 f2=64 e=1548 it_max=2 tag=7
memory free q=0 tag=7
wait idle
