# HARQ store, then combine into the stored buffer
submit q=0 k=1024 f1=31 f2=64 e=1500 rv=0 harq=store it_max=3 snr=0.5 seed=21
submit q=0 k=1024 f1=31 f2=64 e=1500 rv=2 harq=combine harq_in=last harq_out=same it_max=3 snr=0.5 seed=21

# Combine from a random buffer into a separate output buffer
submit q=0 k=2048 f1=31 f2=64 e=3000 rv=1 harq=combine it_max=3 snr=1.0

# Combining at saturation: strong LLRs on a strong earlier transmission
submit q=0 k=1024 f1=31 f2=64 e=3084 rv=0 harq=combine harq_src=tx harq_out=same it_max=2 snr=15

# A chain of three on one buffer, each reading the previous output
submit q=0 k=6144 f1=263 f2=480 e=7000 rv=0 harq=store it_max=2 snr=0.3 seed=33
submit q=0 k=6144 f1=263 f2=480 e=7000 rv=2 harq=combine harq_in=last harq_out=same it_max=2 snr=0.3 seed=33
submit q=0 k=6144 f1=263 f2=480 e=7000 rv=3 harq=combine harq_in=last harq_out=same it_max=2 snr=0.3 seed=33

# Limited buffer: positions at and beyond Ncb read back as 0
submit q=0 k=1024 f1=31 f2=64 e=2000 rv=1 ncb=1500 harq=store it_max=2 snr=1.0
