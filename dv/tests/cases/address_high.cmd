# Rings and buffers above 4 GB, so every client drives address bits 39:32
memory place=0xA55A000000
queue 0 setup sq=3 cq=3
submit q=0 k=1024 f1=31 f2=64 e=3084 harq=store it_max=2
submit q=0 k=1024 f1=31 f2=64 e=1500 rv=2 harq=combine harq_in=last it_max=2
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=1
submit q=0 k=40 f1=4 f2=10 e=132 expect=invalid:3
inject desc resp=slverr
submit q=0 k=40 f1=3 f2=10 e=132 expect=fetch_error
wait idle
read SQ_BASE_HI(0) value=0xA5
read CQ_BASE_HI(0) value=0xA5

# Close to the top of the 40-bit space
memory place=0xFFF0000000
queue 1 setup sq=3 cq=3
submit q=1 k=6144 f1=263 f2=480 e=18444 harq=combine it_max=2
submit q=1 op=enc k=6144 f1=263 f2=480 e=9000 rv=3
inject out resp=decerr
submit q=1 k=512 f1=31 f2=64 e=1548 it_max=2 expect=dma_error:132
wait idle
read SQ_BASE_HI(1) value=0xFF
read CQ_BASE_HI(1) value=0xFF

# A ring below 4 GB with its job's buffers above, and the reverse
memory place=0x08000000
queue 2 setup sq=3 cq=3
memory place=0x1000000000
submit q=2 k=2048 f1=31 f2=64 e=6156 harq=store it_max=2
queue 3 setup sq=3 cq=3
memory place=0x0C000000
submit q=3 k=512 f1=31 f2=64 e=1548 it_max=2
wait idle
read SQ_BASE_HI(2) value=0
read SQ_BASE_HI(3) value=0x10
