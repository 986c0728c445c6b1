# A packed block commits into the group beside a running block whose group is partly fenced. Engines 0, 1,
# 4 and 5 are unfenced (0 and 2 in the small build), so the first block runs its lanes in two passes, and the
# second block commits while a window of the first is open. Each block must decode as it does alone.
memory latency=20 stall=0
queue 0 setup
queue 1 setup
write FENCE_SET large:0xFFCC,small:0xA
read FENCE_MASK value=large:0xFFCC,small:0xA
poll FENCE_ACK value=large:0xFFCC,small:0xA
queue 0 pause
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 it_min=2 it_max=2 stop=none seed=51
submit q=0 k=40 f1=auto e=132 it_min=2 it_max=2 stop=none seed=52
queue 0 resume
wait idle
check_idle

# The same blocks again with more of them in flight, so that commits fall at other points of the windows
queue 0 pause
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 it_min=2 it_max=6 stop=none seed=53
submit q=0 k=40 f1=auto e=132 it_min=2 it_max=2 stop=none seed=54
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 it_min=2 it_max=3 stop=none seed=55
submit q=0 k=40 f1=auto e=132 it_min=2 it_max=4 stop=none seed=56
queue 0 resume
wait idle
check_idle
unfence siso=all
read FENCE_MASK value=0

# The fence written while the first block runs, and the second block posted after it, so that the second block
# commits beside a block that changed its mask at a half-iteration boundary
perf clear
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 it_min=6 it_max=6 stop=none seed=57
poll PERF_BUSY above=large:60,small:60
write FENCE_SET large:0xFFCC,small:0xA
submit q=1 k=40 f1=auto e=132 it_min=2 it_max=2 stop=none seed=58
submit q=1 k=large:128,small:64 f1=auto e=large:396,small:204 it_min=2 it_max=2 stop=none seed=59
wait idle
check_idle

# A fence clear that lets a waiting block start at once beside a running one
write FENCE_SET large:0xFFFC,small:0xE
poll FENCE_ACK value=large:0xFFFC,small:0xE
queue 0 pause
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 it_min=4 it_max=4 stop=none seed=60
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 it_min=2 it_max=2 stop=none seed=61
perf clear
queue 0 resume
poll PERF_BUSY above=large:100,small:100
write FENCE_CLEAR large:0x00CC,small:0x8
wait idle
check_idle
unfence siso=all
read FENCE_MASK value=0
