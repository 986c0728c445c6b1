# One duo-binary block three times: unfenced, fenced in mid half-iteration and on one engine, with
# blocks of another queue bit-exact beside it
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=3 seed=77
wait idle
perf clear
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=3 seed=77
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=1 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/2 it_max=3
poll PERF_BUSY above=300
fence siso=top:2 wait_ack=1
wait idle
fence siso=from:1 wait_ack=1
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=3 seed=77
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/3 it_max=3
submit q=1 k=40 f1=3 f2=10 e=132 it_max=3
wait idle
unfence siso=all
read FENCE_MASK value=0

# A fence lifted in mid half-iteration of a block of N = 864
fence siso=top:2 wait_ack=1
perf clear
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=2/5 it_max=4 seed=78
poll PERF_BUSY above=200
unfence siso=all
wait idle
read FENCE_MASK value=0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 it_max=2
