# Decode results in DMA_ERROR records of a failed output write, with early stops, a CRC failure and a clean job beside
queue 0 setup
queue 1 setup
inject out resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly1 stop=crc it_max=8 expect=dma_error:4
inject out resp=decerr
submit q=0 k=2048 f1=31 f2=64 e=6156 crc=poly2 stop=stability it_max=8 expect=dma_error:132
inject out resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly1 it_max=3 snr=-2 expect=dma_error:4
inject out resp=slverr count=1
submit q=0 k=6144 f1=263 f2=480 e=18444 algo=maxlog crc=poly1 stop=either it_max=6 expect=dma_error:4
submit q=1 k=1024 f1=31 f2=64 e=3084 crc=poly1 stop=crc it_max=8
