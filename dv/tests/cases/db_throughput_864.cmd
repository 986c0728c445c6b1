# Back-to-back N = 864 blocks at six iterations, and the half-iteration from single blocks at three and six
memory latency=100 stall=25
queue 0 setup sq=4 cq=4

# Each block runs alone, so its busy cycles hold its fill, its half-iterations and its drain and nothing
# of its neighbours in a stream
perf clear
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=3 stop=none snr=0.8
wait idle
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=3 stop=none snr=0.8
wait idle
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=3 stop=none snr=0.8
wait idle
perf report name=db_864_three iterations=3 save=three
perf clear
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=6 stop=none snr=0.8
wait idle
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=6 stop=none snr=0.8
wait idle
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=6 stop=none snr=0.8
wait idle
perf report name=db_864_half iterations=6 half_from=three n=864

# Bits per clock of a back-to-back stream, counted from its first record on
submit q=0 count=6 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 it_max=6 stop=none snr=0.8
wait completions=7
perf clear
wait completions=12
perf report name=db_throughput_864 k=1728
