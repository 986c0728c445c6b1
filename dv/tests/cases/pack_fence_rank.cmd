# A fence of one engine of a running packed block, set in mid half-iteration, moves its lanes onto the engines
# left in its group. Then blocks commit while that engine stays fenced, the last of them into its group.
queue 0 setup
queue 1 setup
queue 2 setup
queue 3 setup
queue 0 pause
queue 1 pause
submit q=0 k=large:536,small:104 f1=auto e=large:1620,small:324 stop=none it_max=8 seed=21
submit q=1 k=large:536,small:104 f1=auto e=large:1620,small:324 stop=none it_max=8 seed=22
queue 0 resume
queue 1 resume
poll PERF_RUNNING_MAX above=1 timeout=20000
poll PERF_BUSY above=large:600,small:500
fence siso=large:5-5,small:3-3 wait_ack=1
wait idle

# Every group takes a block, the fenced one last because it has the fewest unfenced engines
each_queue queue @ pause
each_queue submit q=@ k=large:536,small:104 f1=auto e=large:1620,small:324 crc=poly1 stop=either it_max=6 snr=2
each_queue queue @ resume
wait idle
unfence siso=all
read FENCE_MASK value=0
