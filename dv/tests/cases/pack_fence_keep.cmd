# Packed blocks run in engines 0 to 3 and 4 to 7 (0 and 1, 2 and 3 in the small build). FENCE_SET 5 (3) is
# acknowledged, then FENCE_SET 4, 6, 7 (2) would leave the second group without an engine. Its block keeps the
# mask it had, so those engines are acknowledged only after it ends, and engine 5 (3) stays fenced.
queue 0 setup
queue 1 setup
queue 0 pause
queue 1 pause
submit q=0 k=large:536,small:104 f1=auto e=large:1620,small:324 stop=none it_max=15 seed=31
submit q=1 k=large:536,small:104 f1=auto e=large:1620,small:324 stop=none it_max=15 seed=32
queue 0 resume
queue 1 resume
poll PERF_RUNNING_MAX above=1 timeout=20000
poll PERF_BUSY above=large:500,small:400
fence siso=large:5-5,small:3-3 wait_ack=1
write FENCE_SET large:0xD0,small:0x4
wait 400
read FENCE_ACK value=large:0x20,small:0x8 mask=large:0xF0,small:0xC
check_pending q=0 value=1
check_pending q=1 value=1
poll FENCE_ACK mask=large:0xF0,small:0xC value=large:0xF0,small:0xC
wait idle

# A block that comes while the group is fenced decodes elsewhere
submit q=0 k=large:536,small:104 f1=auto e=large:1620,small:324 stop=none it_max=4 seed=33
wait idle
read FENCE_MASK value=large:0xF0,small:0xC
unfence siso=all
read FENCE_MASK value=0
