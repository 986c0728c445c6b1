# Encode jobs use the column permutation that is live when they are accepted
memory latency=100 stall=25
queue 0 setup
queue 1 setup

# Identity pattern staged while a long job runs under the LTE pattern
write COLPERM0 0x03020100
write COLPERM1 0x07060504
write COLPERM2 0x0B0A0908
write COLPERM3 0x0F0E0D0C
write COLPERM4 0x13121110
write COLPERM5 0x17161514
write COLPERM6 0x1B1A1918
write COLPERM7 0x1F1E1D1C
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=1
poll SQ_HEAD(0) value=1
write APPLY 1
submit q=0 op=enc k=1024 f1=31 f2=64 e=3100 rv=1
submit q=0 op=enc k=40 f1=3 f2=10 e=132 rv=0
submit q=0 op=enc k=2048 f1=31 f2=64 e=7000 rv=3 ncb=4000 filler=8
submit q=0 op=enc k=512 f1=31 f2=64 e=1600 rv=2 crc_attach=poly1 tag=50
submit q=1 llr_from=encode:50 crc=poly1 stop=crc snr=2.5 seed=51
wait idle

# Reversed pattern
write COLPERM0 0x1C1D1E1F
write COLPERM1 0x18191A1B
write COLPERM2 0x14151617
write COLPERM3 0x10111213
write COLPERM4 0x0C0D0E0F
write COLPERM5 0x08090A0B
write COLPERM6 0x04050607
write COLPERM7 0x00010203
write APPLY 1
submit q=0 op=enc k=6144 f1=263 f2=480 e=9000 rv=2 filler=24
submit q=0 op=enc k=256 f1=15 f2=32 e=900 rv=1 crc_attach=poly2 tag=60
submit q=1 llr_from=encode:60 crc=poly2 stop=crc snr=2.5 seed=61
wait idle
