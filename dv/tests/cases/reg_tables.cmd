# Staged polynomial stays staged until APPLY
write CRC_POLY2 0x5D6DCB
read CRC_POLY2 value=0x5D6DCB
read LIVE_CRC_POLY2 value=0x800063

# Half-written column permutation: entries 0 and 31 swapped in two writes
write COLPERM0 0x1808101F
submit q=0 k=1024 f1=31 f2=64 e=3100 rv=1 crc=poly2 stop=crc it_max=4 snr=2.0
wait idle
write APPLY 1 err
read LIVE_COLPERM0 value=0x18081000
read LIVE_CRC_POLY2 value=0x800063

# Complete the swap, then make it live
write COLPERM7 0x000F1707
write APPLY 1
read LIVE_COLPERM0 value=0x1808101F
read LIVE_COLPERM7 value=0x000F1707
read LIVE_CRC_POLY2 value=0x5D6DCB
submit q=0 k=1024 f1=31 f2=64 e=3100 rv=1 crc=poly2 stop=crc it_max=4 snr=2.0
submit q=0 k=2048 f1=31 f2=64 e=4000 rv=2 crc=poly1 stop=crc it_max=4 snr=2.0
wait idle

# A staged polynomial change does not reach a job accepted before APPLY
write CRC_POLY1 0x000003
submit q=0 k=512 f1=31 f2=64 e=1600 crc=poly1 stop=crc it_max=3 snr=2.5
wait idle
write APPLY 1
read LIVE_CRC_POLY1 value=0x000003
submit q=0 k=512 f1=31 f2=64 e=1600 crc=poly1 stop=crc it_max=3 snr=2.5
