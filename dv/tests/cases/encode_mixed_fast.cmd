# As encode_mixed, but at three iterations, where the decoder needs its input twice as fast.
# The counters start at the first decode completion, so the first block's fill is left out.
memory latency=100 stall=25
queue 0 setup sq=5 cq=5
queue 1 setup sq=4 cq=4
queue 0 pause
queue 1 pause
submit q=1 count=8 k=6144 f1=263 f2=480 e=18444 it_max=3 stop=none seed=300
memory seed=7
queue 0 resume
queue 1 resume
enc wait q=1 left=7
perf clear
enc wait q=1
enc perf save=alone

# The same decode jobs while the encoder always has a job waiting
queue 0 pause
queue 1 pause
submit q=0 count=24 op=enc k=6144 f1=263 f2=480 e=18444 rv=1 seed=400
submit q=1 count=8 k=6144 f1=263 f2=480 e=18444 it_max=3 stop=none seed=300
memory seed=7
queue 0 resume
queue 1 resume
enc wait q=1 left=7
perf clear
enc wait q=1
enc perf compare=alone k=6144 tol=0.02 idle_max=64
