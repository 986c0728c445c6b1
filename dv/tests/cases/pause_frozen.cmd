# Pause and disable stop acceptance at their write, while short jobs of each pipeline stream in
queue 0 setup sq=7 cq=7
queue 1 setup sq=7 cq=7
queue 2 setup sq=7 cq=7

# Decode jobs
submit q=0 count=60 k=40 f1=3 f2=10 e=132 it_max=1
wait 37
queue 0 pause frozen=1500
queue 0 resume
wait 113
queue 0 disable frozen=1500
queue 0 enable
wait 61
queue 0 pause frozen=1500
queue 0 resume
wait 250
queue 0 disable frozen=1500
queue 0 enable
wait 19
queue 0 pause frozen=1500
queue 0 resume
wait 170
queue 0 disable frozen=1500
queue 0 enable
wait idle

# Encode jobs
submit q=1 count=60 op=enc k=40 f1=3 f2=10 e=132
wait 29
queue 1 pause frozen=1000
queue 1 resume
wait 83
queue 1 disable frozen=1000
queue 1 enable
wait 140
queue 1 pause frozen=1000
queue 1 resume
wait 7
queue 1 disable frozen=1000
queue 1 enable
wait idle

# INVALID heads, which need no pipeline
submit q=2 count=100 op=2 k=40 e=132 expect=invalid:1
wait 11
queue 2 pause frozen=800
queue 2 resume
wait 53
queue 2 disable frozen=800
queue 2 enable
wait 3
queue 2 pause frozen=800
queue 2 resume
wait 97
queue 2 disable frozen=800
queue 2 enable
wait idle
