# A flush of nine descriptors into a one-slot completion ring while another queue keeps completing
queue 0 setup sq=5 cq=2
queue 1 setup sq=4 cq=0
submit q=0 count=4 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=1 count=9 k=1024 f1=31 f2=64 e=3084 it_max=3 seed=500
wait 1500
queue 1 hold
queue 1 flush
submit q=0 count=12 k=512 f1=31 f2=64 e=1548 it_max=2 seed=700
wait 30000
check_pending q=0 value=0
read Q_STATUS(1) mask=0x2 value=0x2
queue 1 release
wait idle
poll Q_STATUS(1) mask=0x2 value=0
read Q_CTRL(1) mask=0x2 value=0x2
read SQ_HEAD(1) value=9
queue 1 resume
submit q=1 count=2 k=512 f1=31 f2=64 e=1548 it_max=2
qstat check
