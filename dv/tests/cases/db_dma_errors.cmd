# SLVERR and DECERR on the buffers of duo-binary decode and encode jobs, with clean jobs of both codes beside
queue 0 setup
queue 1 setup
inject llr resp=slverr
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 it_max=2 expect=dma_error:1
submit q=1 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=2/5 it_max=2
inject llr resp=decerr beat=3
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=2 expect=dma_error:129
submit q=1 k=1024 f1=31 f2=64 e=3084 it_max=2

# Failed output writes carry the decode results of the model
inject out resp=slverr
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 crc=poly1 crc_attach=poly1 stop=crc it_max=8 snr=1.5 expect=dma_error:4
inject out resp=decerr
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/2 stop=stability it_max=8 snr=3.0 expect=dma_error:132
inject out resp=slverr count=1
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 crc=poly2 crc_attach=poly1 it_max=3 expect=dma_error:4
submit q=1 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/3 crc=poly1 crc_attach=poly1 stop=crc it_max=8 snr=3.0

# Encoder input read and output write
inject in resp=slverr
submit q=0 op=enc code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 expect=dma_error:5
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/3
inject in resp=decerr count=1
submit q=0 op=enc code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/2 expect=dma_error:133
inject out resp=slverr
submit q=0 op=enc code=db n=2368 p0=53 p1=66 p2=24 p3=2 rate=2/5 expect=dma_error:6
inject out resp=decerr count=1
submit q=0 op=enc code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=6/7 expect=dma_error:134
submit q=0 op=enc code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=3/4
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3 it_max=2
