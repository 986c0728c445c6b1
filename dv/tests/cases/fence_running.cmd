# Fences of one engine, four engines and all but one, each set while a block runs
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=4 seed=41
poll PERF_BUSY above=300
fence siso=0-0
wait idle
unfence siso=all

# The small build has no engine 4, so it fences engines 1 to 3, all but one of its four
perf clear
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=4 seed=42
poll PERF_BUSY above=300
fence siso=1-4
wait idle
unfence siso=all

perf clear
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=4 seed=43
poll PERF_BUSY above=300
fence siso=from:1
submit q=0 k=2048 f1=31 f2=64 e=6156 it_max=2
wait idle
unfence siso=all
read FENCE_MASK value=0
