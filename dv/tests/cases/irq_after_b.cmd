# The interrupt for a record rises only after its B response, here up to 600 cycles after the write data
memory latency=300
write IRQ_ENABLE 0x3
queue 0 setup
queue 1 setup
queue 1 coalesce count=2
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
irq rise timeout=20000
write IRQ_STATUS 0x1
wait 2
irq 0
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200
irq rise timeout=20000
write IRQ_STATUS 0x1
wait 2
submit q=1 count=2 k=40 f1=4 f2=10 e=132 expect=invalid:3
wait completions=3
wait 2
irq 0
irq rise timeout=20000
write IRQ_STATUS 0x2
wait 2
irq 0
