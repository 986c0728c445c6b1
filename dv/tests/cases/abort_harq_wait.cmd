# A combine job waiting for an earlier job's HARQ-out writes in another queue is aborted, and moves no data
memory latency=100
queue 0 setup sq=3 cq=3
queue 1 setup sq=3 cq=3
submit q=0 k=6144 f1=263 f2=480 e=18444 harq=store it_max=2 snr=1.0
poll SQ_HEAD(0) value=1
submit q=1 k=6144 f1=263 f2=480 e=9000 rv=2 harq=combine harq_in=last it_max=2 expect=aborted partial=0
poll SQ_HEAD(1) value=1
queue 1 abort
wait idle

# The queue runs on with a new combine job
submit q=1 k=6144 f1=263 f2=480 e=9000 rv=2 harq=combine it_max=2 snr=1.0
