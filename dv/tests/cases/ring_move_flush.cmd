# A head prefetched or in flight before a flush never runs from the moved ring
queue 0 setup sq=3 cq=3
queue 0 pause
submit q=0 count=2 k=40 f1=3 f2=10 e=132 tag=0x0BAD expect=flushed
poll Q_STATUS(0) mask=0x4 value=0x4
queue 0 flush
wait idle
queue 0 disable
poll Q_STATUS(0) mask=0x7 value=0x1
queue 0 setup sq=3 cq=3 enable=1
queue 0 resume
submit q=0 k=48 f1=5 f2=12 e=200 tag=0x600D
submit q=0 k=64 f1=auto e=204 tag=0x600E
wait idle

# Descriptor read still on the bus when the flush is written
memory latency=300
queue 0 pause
submit q=0 k=40 f1=3 f2=10 e=132 tag=0x0BAE expect=flushed
queue 0 flush
wait idle
queue 0 disable
poll Q_STATUS(0) mask=0x7 value=0x1
memory latency=30
queue 0 setup sq=3 cq=3 enable=1
queue 0 resume
submit q=0 k=48 f1=5 f2=12 e=200 tag=0x600F
