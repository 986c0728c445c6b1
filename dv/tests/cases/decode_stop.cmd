# Early stop by CRC with each polynomial
submit q=0 k=6144 f1=263 f2=480 e=18444 crc=poly2 stop=crc it_max=8 snr=1.2
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly1 stop=crc it_max=8 snr=1.2

# Stability, either rule and no early stop
submit q=0 k=1024 f1=31 f2=64 e=3084 stop=stability it_max=8 snr=1.5
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly2 stop=either it_max=8 snr=1.5
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly2 stop=none it_max=5 snr=1.5

# it_min holds off a stop that would come early
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly2 stop=crc it_min=4 it_max=8 snr=3.0
submit q=0 k=1024 f1=31 f2=64 e=3084 stop=stability it_min=5 it_max=8 snr=3.0

# The CRC never passes: completes OK at it_max with crc_checked and no crc_pass
submit q=0 k=1024 f1=31 f2=64 e=3084 crc=poly1 crc_attach=poly2 stop=crc it_max=3 snr=3.0

# Block R1: a failing CRC at it_max, then a different K, P and polynomial at once
submit q=0 k=6144 f1=263 f2=480 e=18444 crc=poly1 crc_attach=poly2 stop=crc it_max=2 snr=2.0
submit q=0 k=6136 f1=auto e=18420 crc=poly2 stop=crc it_max=4 snr=2.0
