# Encoder cycles per job for K=6144, E=18444 behind the 100-cycle memory model
memory latency=100 stall=25
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=0
enc cycles tags=1 name=encode_single
submit q=0 count=8 op=enc k=6144 f1=263 f2=480 e=18444 rv=0
enc cycles tags=2-9 name=encode_back_to_back
