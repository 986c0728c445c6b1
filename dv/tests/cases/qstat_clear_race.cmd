# QSTAT clears that meet the count update of a record of their queue
queue 0 setup sq=5 cq=5
queue 1 setup sq=5 cq=5
submit q=0 count=6 k=40 f1=3 f2=10 e=132 crc=poly1 stop=crc crc_attach=poly1 it_max=4 snr=3
submit q=0 count=3 k=40 f1=2 f2=10 e=132 expect=invalid:3
submit q=1 count=6 k=40 f1=3 f2=10 e=132 crc=poly2 crc_attach=none it_max=2
submit q=0 count=6 k=40 f1=3 f2=10 e=132 crc=poly2 stop=either crc_attach=none it_max=3 snr=2
submit q=0 count=3 k=40 f1=2 f2=10 e=132 expect=invalid:3
submit q=0 count=4 k=40 f1=3 f2=10 e=132 algo=maxlog it_max=2 noiseless=1

# Snapshot and clear from zero to four cycles after the memory offers a record's B response
qstat clear q=0 delay=0
qstat clear q=0 delay=1
qstat clear q=0 delay=2
qstat clear q=0 delay=3
qstat clear q=0 delay=4
qstat clear q=0 delay=0
qstat clear q=0 delay=1
qstat clear q=0 delay=2
qstat clear q=0 delay=3
qstat clear q=0 delay=4
wait idle
qstat check
qstat races min=8
