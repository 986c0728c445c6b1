# ERROR keeps the first failing queue, and every queue with a failed completion write is paused
write IRQ_ENABLE 0x10000
queue 0 setup
queue 1 setup
queue 2 setup
queue 3 setup
inject cpl resp=slverr
submit q=2 k=40 f1=3 f2=10 e=132 it_max=2 expect=lost
wait idle
inject clear
poll STATUS mask=0x2 value=0x2
read ERROR value=0x201
inject cpl resp=decerr
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2 expect=lost
wait idle
inject clear
wait 20
read ERROR value=0x201
read Q_CTRL(1) value=0x2 mask=0x2
read Q_CTRL(2) value=0x2 mask=0x2
read Q_CTRL(0) value=0 mask=0x2
read IRQ_STATUS value=0x10000 mask=0x10000
irq 1
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle

# Writes that miss bit 0 or bit 16 clear nothing
write ERROR 0x1 strb=0xE
read ERROR value=0x201
write ERROR 0xFF00
read ERROR value=0x201
write IRQ_STATUS 0x10000 strb=0xB
read IRQ_STATUS value=0x10000 mask=0x10000

# Clearing bit 0 clears the queue field, and the next error records its own queue
write ERROR 0x1
read ERROR value=0
write IRQ_STATUS 0x10000
read IRQ_STATUS value=0 mask=0x10000
wait 2
irq 0
inject cpl resp=slverr
submit q=3 k=40 f1=3 f2=10 e=132 it_max=2 expect=lost
wait idle
inject clear
wait 20
read ERROR value=0x301
read IRQ_STATUS value=0x10000 mask=0x10000
read Q_CTRL(3) value=0x2 mask=0x2
irq 1

# The paused queues run again once resumed
queue 1 resume
queue 2 resume
queue 3 resume
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
submit q=2 k=40 f1=3 f2=10 e=132 it_max=2
submit q=3 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
write IRQ_STATUS 0x10000
write ERROR 0x1
read ERROR value=0

# A failed completion write does not count toward the queue's interrupt threshold
write IRQ_ENABLE 0x1
queue 0 coalesce count=2
write IRQ_STATUS 0xFFFF
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
inject cpl resp=slverr
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2 expect=lost
wait idle
inject clear
wait 300
read IRQ_STATUS value=0x10000 mask=0x10001
read Q_CTRL(0) value=0x2 mask=0x2
queue 0 resume
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
write IRQ_STATUS 0x10001
write ERROR 0x1
write IRQ_ENABLE 0
