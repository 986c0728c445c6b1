# SLVERR and DECERR on the encoder's input read and output write, on every beat or on one, with clean jobs beside
queue 0 setup
queue 1 setup
inject in resp=slverr
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 expect=dma_error:5
submit q=1 op=enc k=512 f1=31 f2=64 e=1548 rv=1
inject in resp=decerr count=1
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 expect=dma_error:133
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=2
inject out resp=slverr
submit q=0 op=enc k=2048 f1=31 f2=64 e=6156 rv=2 expect=dma_error:6
inject out resp=decerr count=1
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=1 expect=dma_error:134
inject out resp=slverr count=1
submit q=0 op=enc k=40 f1=3 f2=10 e=132 expect=dma_error:6
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=3
submit q=1 op=enc k=6144 f1=263 f2=480 e=18444 rv=2
