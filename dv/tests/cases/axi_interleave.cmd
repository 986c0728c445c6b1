# Read data of different IDs interleaved beat by beat, as AXI4 allows
memory latency=60 stall=25 interleave=1
queue 0 setup
queue 1 setup
submit q=0 k=1024 f1=31 f2=64 e=3084 harq=combine it_max=2
submit q=1 k=512 f1=31 f2=64 e=1548 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=500 it_max=2
submit q=1 k=1024 f1=31 f2=64 e=2000 rv=3 harq=combine harq_out=same it_max=2
submit q=0 k=6144 f1=263 f2=480 e=18444 harq=combine it_max=2
