# The count restarts at the interrupt, not at the clear
write IRQ_ENABLE 0x1
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
queue 0 coalesce count=3
submit q=0 count=3 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
submit q=0 count=2 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
write IRQ_STATUS 0x1
wait 300
read IRQ_STATUS value=0 mask=0x1
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
write IRQ_STATUS 0x1

# Records of every status count toward the threshold
submit q=0 k=40 f1=4 f2=10 e=132 expect=invalid:3
inject desc resp=slverr
submit q=0 k=40 f1=3 f2=10 e=132 expect=fetch_error
wait idle
inject clear
wait 300
read IRQ_STATUS value=0 mask=0x1
inject llr resp=slverr
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2 expect=dma_error:1
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
write IRQ_STATUS 0x1

# A count of 0 acts as 1
queue 0 coalesce count=0
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
write IRQ_STATUS 0x1

# Timer 0 never fires, and the count goes on across the wait
queue 0 coalesce count=4 timer=0
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 5000
read IRQ_STATUS value=0 mask=0x1
submit q=0 count=3 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
write IRQ_STATUS 0x1

# Timer of 100 units: not before 1,600 cycles after the record, and soon after
queue 0 coalesce count=8 timer=100
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 1450
read IRQ_STATUS value=0 mask=0x1
poll IRQ_STATUS mask=0x1 value=0x1 timeout=300
write IRQ_STATUS 0x1

# With no record the timer stays quiet
wait 4000
read IRQ_STATUS value=0 mask=0x1

# A second record does not restart the timer, which runs from the first one after the interrupt
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 700
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=700
write IRQ_STATUS 0x1

# An interrupt by count restarts the timer, which then runs from the next record
queue 0 coalesce count=3 timer=100
submit q=0 count=3 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
write IRQ_STATUS 0x1
wait 800
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 1000
read IRQ_STATUS value=0 mask=0x1
poll IRQ_STATUS mask=0x1 value=0x1 timeout=800
write IRQ_STATUS 0x1

# Enable and disable while the bit is set
write IRQ_ENABLE 0
queue 0 coalesce count=1
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
irq 0
write IRQ_ENABLE 0x1
wait 2
irq 1
write IRQ_ENABLE 0
wait 2
irq 0
read IRQ_STATUS value=0x1 mask=0x1
write IRQ_ENABLE 0x1
wait 2
irq 1
write IRQ_STATUS 0x1
wait 2
irq 0

# Each queue keeps its own count
write IRQ_ENABLE 0x3
queue 0 coalesce count=2
queue 1 coalesce count=1
submit q=1 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x2 value=0x2 timeout=500
read IRQ_STATUS value=0x2 mask=0x3
irq 1
write IRQ_STATUS 0x2
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 300
read IRQ_STATUS value=0 mask=0x3
wait 2
irq 0
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
read IRQ_STATUS value=0x1 mask=0x3
write IRQ_STATUS 0x1
write IRQ_ENABLE 0
