# Buffers and rings that end exactly at the top of the 40-bit address space
queue 0 setup sq=3 cq=3
submit q=0 k=1024 f1=31 f2=64 e=3072 llr=0xFFFFFFF400 harq=store harq_out=0xFFFFFFD000 it_max=2
wait idle
submit q=0 k=512 f1=31 f2=64 e=1548 out=0xFFFFFFFFC0 it_max=2
wait idle
submit q=0 k=40 f1=3 f2=10 e=132 harq=combine harq_in=0xFFFFFFFF40 harq_out=same it_max=2
wait idle
submit q=0 op=enc k=6144 f1=263 f2=480 e=9000 in=0xFFFFFFFD00 rv=1
wait idle
submit q=0 op=enc k=1024 f1=31 f2=64 e=512 out=0xFFFFFFFFC0 rv=2
wait idle

# A submission ring, then a completion ring, in the last 4 KB
queue 1 setup sq=6 cq=8 sq_base=0xFFFFFFF000 cq_base=0xFFFFFFE000
submit q=1 count=70 k=40 f1=3 f2=10 e=132 it_max=1
wait idle
queue 1 disable
poll Q_STATUS(1) mask=0x1 value=0x1
queue 1 setup sq=6 cq=8 sq_base=0xFFFFFFD000 cq_base=0xFFFFFFF000 enable=1
submit q=1 count=260 op=2 k=40 e=132 expect=invalid:1
submit q=1 k=40 f1=3 f2=10 e=132 it_max=1
