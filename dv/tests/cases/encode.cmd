# Encode jobs across K, rv, E against Ncb, short Ncb and filler, on four queues
queue 0 setup
queue 1 setup
queue 2 setup
queue 3 setup
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=0
submit q=0 op=enc k=40 f1=3 f2=10 e=150 rv=3
submit q=0 op=enc k=6144 f1=263 f2=480 e=9000 rv=2 filler=16

# Every rv at rate 1/3, then the smallest E
submit q=1 op=enc k=512 f1=31 f2=64 e=1548 rv=0
submit q=1 op=enc k=512 f1=31 f2=64 e=1548 rv=1
submit q=1 op=enc k=512 f1=31 f2=64 e=1548 rv=2
submit q=1 op=enc k=512 f1=31 f2=64 e=1548 rv=3
submit q=1 op=enc k=2048 f1=31 f2=64 e=2048 rv=1

# Repetition past Kw, and Ncb below Kw with E above and below it
submit q=2 op=enc k=2048 f1=31 f2=64 e=14001 rv=3
submit q=2 op=enc k=1024 f1=31 f2=64 e=5000 rv=2 ncb=2000
submit q=2 op=enc k=1024 f1=31 f2=64 e=1500 rv=0 ncb=2000
submit q=2 op=enc k=1024 f1=31 f2=64 e=1025 rv=1 ncb=1024 filler=24
submit q=2 op=enc k=6120 f1=auto e=6200 rv=1 ncb=6500 seed=61

# Short blocks, the largest filler, and an INVALID encode record with its encode bit
submit q=3 op=enc k=40 f1=3 f2=10 e=517 rv=2 ncb=40
# k0 = 40 equals Ncb here, so the walk starts at position 0
submit q=3 op=enc k=40 f1=3 f2=10 e=100 rv=3 ncb=40
submit q=3 op=enc k=48 f1=7 f2=12 e=48 rv=3
submit q=3 op=enc k=256 f1=15 f2=32 e=799 rv=0 filler=255
submit q=3 op=enc k=4096 f1=31 f2=64 e=12300 rv=3 filler=8
submit q=3 op=enc k=36 f1=3 f2=10 e=132 expect=invalid:2
submit q=3 op=enc k=512 f1=31 f2=64 e=500 expect=invalid:7
submit q=3 op=enc k=512 f1=31 f2=64 e=1600 rsvd=3:25 expect=invalid:8
submit q=3 op=enc k=512 f1=31 f2=64 e=1600 ncb=504 expect=invalid:10
submit q=3 op=enc k=512 f1=31 f2=64 e=1600 out=0x7100010 expect=invalid:13

# Fields an encode job ignores: rules 11 and 12, HARQ mode and buffers, algorithm, CRC and stop
submit q=1 op=enc k=1024 f1=31 f2=64 e=3200 rv=2 it_max=0 it_min=15 scale=31 algo=maxlog crc=poly2 stop=either harq=combine harq_in=0x7000004 harq_out=0x7000044
