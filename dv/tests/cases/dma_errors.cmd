# SLVERR and DECERR on every data channel of a decode job, with a clean job alongside
queue 0 setup
queue 1 setup
inject llr resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=2 expect=dma_error:1
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=2
inject llr resp=decerr beat=3
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=2 expect=dma_error:129
inject harq_in resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 harq=combine it_max=2 expect=dma_error:2
submit q=1 k=2048 f1=31 f2=64 e=6156 it_max=2
inject harq_in resp=decerr
submit q=0 k=512 f1=31 f2=64 e=1548 harq=combine harq_out=same it_max=2 expect=dma_error:130
inject harq_out resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 harq=store it_max=2 expect=dma_error:3
inject harq_out resp=decerr
submit q=0 k=1024 f1=31 f2=64 e=3084 harq=combine it_max=2 expect=dma_error:131
inject out resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=2 expect=dma_error:4
inject out resp=decerr
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2 expect=dma_error:132

# A late LLR error in a single-pass HARQ store, where HARQ-out streams during the pass
inject range lo=0x3000400 hi=0x3000600
submit q=0 k=1024 f1=31 f2=64 e=1548 harq=store llr=0x3000000 it_max=2 expect=dma_error:1

submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=2
submit q=1 k=6144 f1=263 f2=480 e=18444 it_max=2
