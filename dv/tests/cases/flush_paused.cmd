# Flush of a queue that is already paused, with its head prefetched
queue 0 setup sq=3 cq=3
queue 0 pause
submit q=0 count=3 k=40 f1=3 f2=10 e=132 expect=flushed
poll Q_STATUS(0) mask=0x4 value=0x4
queue 0 flush
wait idle
poll Q_STATUS(0) mask=0x6 value=0x0
read SQ_HEAD(0) value=3
queue 0 resume
submit q=0 k=48 f1=5 f2=12 e=200 it_max=2
