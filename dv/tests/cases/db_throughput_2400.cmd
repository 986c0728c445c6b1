# Back-to-back N = 2400 blocks at six iterations, and the half-iteration from single blocks at three and six
memory latency=100 stall=25
queue 0 setup sq=4 cq=4

# Each block runs alone, so its busy cycles hold its fill, its half-iterations and its drain and nothing
# of its neighbours in a stream
perf clear
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=3 stop=none snr=0.8
wait idle
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=3 stop=none snr=0.8
wait idle
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=3 stop=none snr=0.8
wait idle
perf report name=db_2400_three iterations=3 save=three
perf clear
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=6 stop=none snr=0.8
wait idle
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=6 stop=none snr=0.8
wait idle
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=6 stop=none snr=0.8
wait idle
perf report name=db_2400_half iterations=6 half_from=three n=2400

# Bits per clock of a back-to-back stream, counted from its first record on
submit q=0 count=6 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=6 stop=none snr=0.8
wait completions=7
perf clear
wait completions=12
perf report name=db_throughput_2400 k=4800
