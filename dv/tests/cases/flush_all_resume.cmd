# Every queue paused with one or two descriptors, flushed and resumed until nothing is pending, then new blocks on every queue decode bit-exact
each_queue queue @ setup sq=3 cq=3
each_queue queue @ pause
each_queue submit q=@ k=40 f1=3 f2=10 e=132 expect=flushed
submit q=1 k=1024 f1=31 f2=64 e=3084 expect=flushed
submit q=3 code=db n=24 p0=5 rate=1/3 expect=flushed
each_queue queue @ flush
each_queue queue @ resume
wait idle

# Idle with every ring drained, and it stays so
check_idle
wait 2000
check_idle

# New work on every queue, packed and whole-array blocks
each_queue submit q=@ k=large:128,small:64 f1=auto e=large:396,small:204 it_max=3 crc=poly1 stop=crc
each_queue submit q=@ k=1024 f1=auto e=3084 rv=1 harq=store it_max=2 algo=maxlog scale=0.75
submit q=2 code=db n=48 p0=11 rate=1/2 it_max=3
wait idle
check_idle
qstat check
