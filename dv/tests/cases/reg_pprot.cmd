# PPROT is ignored: accesses with every protection bit set behave as with none
apb pprot=7
read ID value=0x4D435444
read Q_CTRL(0) value=0x100
write IRQ_ENABLE 0x10001
read IRQ_ENABLE value=0x10001
write CRC_POLY1 0x123457
read CRC_POLY1 value=0x123457
write CRC_POLY1 0x864CFB
read 0x01C err
write ID 0 err
write SQ_SIZE(0) 13 err
queue 0 setup sq=3 cq=3
submit q=0 k=512 f1=31 f2=64 e=1548 it_max=2
submit q=0 op=enc k=512 f1=31 f2=64 e=1548 rv=1
wait idle
apb pprot=2
qstat check
read STAT_DONE(0) value=2
write IRQ_STATUS 0x1
write IRQ_ENABLE 0
apb pprot=0
