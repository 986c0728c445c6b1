# Back-to-back packed blocks from every queue: K = 128 (P = 4) in the large build and K = 64 (P = 2) in the small
# one, rate 1/3, six full iterations. Bits per clock are counted from the first records on, and PERF_IDLE_MAX
# bounds the wait of a free group while the next block is ready.
memory latency=100 stall=25
each_queue queue @ setup sq=4 cq=4
each_queue submit q=@ count=6 k=large:128,small:64 f1=auto e=large:396,small:204 harq=none it_max=6 stop=none snr=0.8
wait completions=large:8,small:4
perf clear
wait completions=large:40,small:20
perf report name=pack_throughput k=large:128,small:64 target=large:0.7,small:0.18 idle_max=64 running_min=large:4,small:2
wait idle
