# A HARQ-in read waits for the HARQ-out writes of an earlier job in another queue
memory latency=100
queue 0 setup
queue 1 setup
queue 2 setup
submit q=0 k=6144 f1=263 f2=480 e=18444 harq=store it_max=2 snr=1.0 seed=41
poll SQ_HEAD(0) value=1
submit q=1 k=6144 f1=263 f2=480 e=9000 rv=2 harq=combine harq_in=last harq_out=same it_max=2 snr=1.0 seed=42
poll SQ_HEAD(1) value=1
submit q=2 k=6144 f1=263 f2=480 e=9000 rv=1 harq=combine harq_in=last it_max=2 snr=1.0 seed=43
wait idle

# Short blocks, where the second job's setup is quick enough to overtake the first job's writes
submit q=2 k=1024 f1=31 f2=64 e=3084 harq=store it_max=2 snr=1.0 seed=44
poll SQ_HEAD(2) value=2
submit q=0 k=1024 f1=31 f2=64 e=1500 rv=2 harq=combine harq_in=last harq_out=same it_max=2 snr=1.0 seed=45
poll SQ_HEAD(0) value=2
submit q=1 k=1024 f1=31 f2=64 e=1500 rv=3 harq=combine harq_in=last harq_out=same it_max=2 snr=1.0 seed=46
