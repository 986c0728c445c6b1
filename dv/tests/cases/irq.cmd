# Count threshold: the interrupt waits for the third completion
write IRQ_ENABLE 0x1
queue 0 setup
queue 0 coalesce count=3
submit q=0 count=2 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
wait 300
read IRQ_STATUS value=0 mask=0x1
irq 0
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1
irq 1
write IRQ_STATUS 0x1
read IRQ_STATUS value=0 mask=0x1
irq 0

# Timer: one completion raises the interrupt once 10 units of 16 cycles have passed
queue 0 coalesce count=8 timer=10
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=2000
irq 1
write IRQ_STATUS 0x1

# A disabled source sets its status bit but not irq
write IRQ_ENABLE 0x0
queue 0 coalesce count=1
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
poll IRQ_STATUS mask=0x1 value=0x1
irq 0
write IRQ_STATUS 0x1
