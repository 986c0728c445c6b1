# Early stop by CRC with each polynomial, over the 2N decisions
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 crc=poly1 crc_attach=poly1 stop=crc it_max=8 snr=1.2
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 crc=poly2 crc_attach=poly2 stop=crc it_max=8 snr=1.2
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3 crc=poly1 crc_attach=poly1 stop=crc it_max=8 snr=3.0

# Stability, either rule and no early stop
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 stop=stability it_max=8 snr=1.5
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 crc=poly2 crc_attach=poly2 stop=either it_max=8 snr=1.5
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/3 crc=poly2 crc_attach=poly2 stop=none it_max=5 snr=1.5
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/3 algo=maxlog scale=0.75 stop=stability it_max=8 snr=3.0

# it_min holds off a stop that would come early
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/2 crc=poly1 crc_attach=poly1 stop=crc it_min=4 it_max=8 snr=5.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/2 stop=stability it_min=5 it_max=8 snr=5.0

# The CRC never passes: OK at it_max with crc_checked and no crc_pass
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 crc=poly1 crc_attach=poly2 stop=crc it_max=3 snr=4.0
