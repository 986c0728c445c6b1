# Reset with long reads and HARQ writes in flight, the memory side reset with it
memory latency=100 stall=25
submit q=0 count=3 k=6144 f1=263 f2=480 e=18444 harq=combine it_max=2
submit q=1 count=3 k=1024 f1=31 f2=64 e=3084 harq=store it_max=2
wait 3000
reset cycles=3 first_read=ID value=0x4D435444
read STATUS value=0x1
read Q_CTRL(0) value=0x100
read SQ_HEAD(0) value=0
read SQ_TAIL(0) value=0
read SQ_BASE_LO(0) value=0
read CQ_TAIL(1) value=0
read STAT_DONE(1) value=0
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
wait idle

# Again later in a job, with a different register read in the first cycle
submit q=0 count=2 k=6144 f1=263 f2=480 e=18444 harq=store it_max=3
wait 9000
reset cycles=1 first_read=VERSION value=0x00010000
submit q=1 k=6144 f1=263 f2=480 e=18444 harq=combine it_max=2
