# Writes that arrive while a flush runs
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=0
submit q=1 count=5 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=0 count=3 k=1024 f1=31 f2=64 e=3084 it_max=3
wait 800
queue 1 hold
queue 1 flush
read Q_STATUS(1) mask=0x2 value=0x2

# A doorbell extends the flush
submit q=1 count=2 k=512 f1=31 f2=64 e=1548 it_max=2

# A second flush or an abort has no further effect
queue 1 flush
queue 1 abort

# Resume waits for the end of the flush, and pause cancels it
queue 1 resume
read Q_STATUS(1) mask=0xA value=0xA
read Q_CTRL(1) mask=0x2 value=0x2
queue 1 pause
read Q_STATUS(1) mask=0x8 value=0
queue 1 resume
read Q_STATUS(1) mask=0x8 value=0x8

# Ring registers stay refused, disable is accepted and the flush runs on. Q_CTRL is written whole,
# because a read-modify-write would write pause = 1 and cancel the resume.
write CQ_SIZE(1) 2 err
write SQ_BASE_LO(1) 0x00040000 err
write Q_CTRL(1) 0x100
read Q_STATUS(1) mask=0xA value=0xA
write SQ_SIZE(1) 2 err

# CQ_HEAD takes effect at once
queue 1 release
wait idle
poll Q_STATUS(1) mask=0xA value=0
read Q_CTRL(1) mask=0x3 value=0
read SQ_HEAD(1) value=7
queue 1 enable
submit q=1 k=512 f1=31 f2=64 e=1548 it_max=2
submit q=0 k=512 f1=31 f2=64 e=1548 it_max=2
