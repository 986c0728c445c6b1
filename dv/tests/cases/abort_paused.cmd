# An abort of a paused queue stops its accepted job and leaves the held head and the rest to run after resume
queue 0 setup sq=4 cq=4
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=10 expect=aborted
poll SQ_HEAD(0) value=1
queue 0 pause
submit q=0 count=2 k=1024 f1=31 f2=64 e=3084 it_max=2
poll Q_STATUS(0) mask=0x4 value=0x4
wait 500
queue 0 abort
wait completions=1
wait 1000
check_pending q=0 value=2
read SQ_HEAD(0) value=1
queue 0 resume
wait idle

# The same with an encode job running and a decode head held
submit q=0 op=enc k=6144 f1=263 f2=480 e=60000 rv=1 expect=aborted
poll SQ_HEAD(0) value=4
queue 0 pause
submit q=0 k=512 f1=31 f2=64 e=1548 it_max=2
poll Q_STATUS(0) mask=0x4 value=0x4
queue 0 abort
wait completions=4
check_pending q=0 value=1
queue 0 resume
