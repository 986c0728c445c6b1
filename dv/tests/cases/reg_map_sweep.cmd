# Every word address of the APB space against the register map, at reset and after traffic
map sweep
queue 0 setup sq=3 cq=3
queue 1 setup sq=3 cq=3
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
submit q=1 op=enc k=40 f1=3 f2=10 e=132
wait idle
map sweep
each_queue read Q_CTRL(@) mask=0xF02 value=0x100
read FENCE_MASK value=0
read LIVE_CRC_POLY1 value=0x864CFB
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
submit q=1 op=enc k=40 f1=3 f2=10 e=132
