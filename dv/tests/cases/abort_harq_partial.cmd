# Abort during HARQ-out write-back with harq_in equal to harq_out flags a partly written buffer
memory latency=60
queue 0 setup sq=3 cq=3
queue 1 setup sq=3 cq=3
submit q=1 k=2048 f1=31 f2=64 e=6156 it_max=4
submit q=0 k=6144 f1=263 f2=480 e=36888 rv=1 harq=combine harq_out=same it_max=4 expect=aborted partial=1
wait harq_out_bytes=300 beats=1
queue 0 abort
submit q=0 k=6144 f1=263 f2=480 e=18444 rv=0 harq=combine harq_out=same it_max=2
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=3
wait idle

# The same with a single pass, where HARQ-out streams during combining
submit q=0 k=6144 f1=263 f2=480 e=9000 rv=2 harq=combine harq_out=same it_max=4 expect=aborted partial=1
wait harq_out_bytes=100 beats=1
queue 0 abort
submit q=0 k=1024 f1=31 f2=64 e=3084 harq=combine it_max=2
