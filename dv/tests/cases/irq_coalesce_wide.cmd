# Every bit of both fields reads back, and bits 15:8 read as 0
write IRQ_COALESCE(1) 0xFFFFFFFF
read IRQ_COALESCE(1) value=0xFFFF00FF
write IRQ_COALESCE(1) 0x1

# A count threshold of 200 needs all 200 records
write IRQ_ENABLE 0x1
queue 0 setup sq=8 cq=8
queue 0 coalesce count=200
submit q=0 count=199 k=40 f1=3 f2=10 e=132 it_max=1
wait idle
wait 300
read IRQ_STATUS value=0 mask=0x1
submit q=0 k=40 f1=3 f2=10 e=132 it_max=1
wait idle
poll IRQ_STATUS mask=0x1 value=0x1 timeout=500
write IRQ_STATUS 0x1

# Timer of 0x1001 units, 65,552 cycles, which a narrow timer would cut short
queue 0 coalesce count=8 timer=0x1001
submit q=0 k=40 f1=3 f2=10 e=132 it_max=1
wait idle
wait 65300
read IRQ_STATUS value=0 mask=0x1
poll IRQ_STATUS mask=0x1 value=0x1 timeout=400
irq 1
write IRQ_STATUS 0x1
