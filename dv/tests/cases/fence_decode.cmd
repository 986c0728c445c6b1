# One block three times: unfenced, fenced in mid half-iteration, and on one engine
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=3 seed=77
wait idle
perf clear
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=3 seed=77
poll PERF_BUSY above=300
fence siso=top:2 wait_ack=1
wait idle
fence siso=from:1 wait_ack=1
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=3 seed=77
submit q=0 k=40 f1=3 f2=10 e=132 it_max=3
wait idle
unfence siso=all
read FENCE_MASK value=0
submit q=0 k=6104 f1=auto e=18324 it_max=2
