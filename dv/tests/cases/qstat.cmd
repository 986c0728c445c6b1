# Per-queue statistics against the records seen, with snapshot and clear
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly1 stop=crc crc_attach=poly1 it_max=8 snr=4
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly2 crc_attach=none it_max=2
submit q=0 k=1024 f1=30 f2=64 e=3084 expect=invalid:3
inject desc resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 expect=fetch_error
inject llr resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 expect=dma_error:1
submit q=1 k=6144 f1=263 f2=480 e=18444 crc=poly2 stop=either crc_attach=poly2 it_max=8 snr=3
wait idle
qstat check

# A flush and an abort
queue 1 pause
submit q=1 count=3 k=40 f1=3 f2=10 e=132 expect=flushed
queue 1 flush
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=15 expect=aborted
poll SQ_HEAD(0) value=6
wait 1500
queue 0 abort
wait idle
qstat check

# Clear restarts the counters after the snapshot
qstat clear q=0
qstat check q=0
submit q=0 k=512 f1=31 f2=64 e=1548 it_max=2
wait idle
qstat check
