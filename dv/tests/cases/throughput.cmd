# Back-to-back K=6144, HARQ combine, six full iterations
memory latency=100 stall=25
submit q=0 count=6 k=6144 f1=263 f2=480 e=18444 harq=combine it_max=6 stop=none snr=0.8
wait completions=1
perf clear
wait completions=5
perf report name=throughput k=6144 target=large:2.2,small:0.6
