memory latency=100 stall=25
queue 0 setup sq=6 cq=6
submit q=0 count=24 k=6144 f1=263 f2=480 e=18444 harq=combine it_max=6 stop=none snr=0.8
wait completions=2
perf clear
wait completions=22
perf report name=throughput_long k=6144 target=large:2.2,small:0.6
