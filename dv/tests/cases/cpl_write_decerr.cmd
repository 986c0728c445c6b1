# A completion write answered with DECERR is lost like one with SLVERR
write IRQ_ENABLE 0x10000
queue 0 setup
queue 1 setup
submit q=0 k=512 f1=31 f2=64 e=1548 it_max=2
inject cpl resp=decerr
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2 expect=lost
poll STATUS mask=0x2 value=0x2
read ERROR value=0x101 mask=0xFF01
read IRQ_STATUS value=0x10000 mask=0x10000
irq 1
read Q_CTRL(1) value=0x2 mask=0x2
wait idle
write IRQ_STATUS 0x10000
irq 0
write ERROR 0x1
read ERROR value=0 mask=0x1
