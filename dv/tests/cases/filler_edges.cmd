# The largest filler counts of the large block, in decode with HARQ and in encode
queue 0 setup
queue 1 setup
submit q=0 k=6144 f1=263 f2=480 e=18444 filler=6143 it_max=2 noiseless=1
submit q=0 k=6144 f1=263 f2=480 e=6200 filler=6136 rv=2 harq=store it_max=2
submit q=0 k=6144 f1=263 f2=480 e=7000 filler=6136 rv=3 harq=combine harq_in=last harq_out=same harq_src=tx it_max=2
submit q=0 k=6144 f1=263 f2=480 e=6144 filler=4000 ncb=6144 rv=1 it_max=2
submit q=1 op=enc k=6144 f1=263 f2=480 e=18444 filler=6143 rv=0
submit q=1 op=enc k=6144 f1=263 f2=480 e=6150 filler=6136 rv=3 ncb=6200
submit q=1 op=enc k=40 f1=3 f2=10 e=40 filler=39 rv=2 ncb=40
