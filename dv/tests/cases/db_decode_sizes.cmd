# Every duo-binary block size in Log-MAP and Max-Log-MAP, the standard's rates taken in turn
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3 algo=logmap crc=poly1 crc_attach=poly1 it_max=6 snr=1.5
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=2/5 algo=maxlog scale=0.75 it_max=6 snr=2.0

# The interleaver of the worked example, P = 3
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/2 algo=logmap it_max=6 snr=3.0
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=2/3 algo=maxlog scale=0.75 it_max=6 snr=5.0

# One lane in both builds
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=3/4 algo=logmap it_max=6 snr=5.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=4/5 algo=maxlog scale=0.75 it_max=6 snr=6.0

# The 188-byte packet, P = 4, and N = 864, P = 12 in the large build
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=6/7 algo=logmap crc=poly2 crc_attach=poly2 it_max=6 snr=7.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 algo=maxlog scale=0.75 it_max=6 snr=1.0
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=2/5 algo=logmap it_max=6 snr=1.2
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=1/2 algo=maxlog scale=0.75 it_max=6 snr=2.0

# Deepest stores: N = 2,368 (P = 16, large), N = 2,384 (M = 596) and the largest block
submit q=0 code=db n=2368 p0=53 p1=66 p2=24 p3=2 rate=2/3 algo=logmap it_max=6 snr=3.5
submit q=0 code=db n=2368 p0=53 p1=66 p2=24 p3=2 rate=3/4 algo=maxlog scale=0.75 it_max=6 snr=4.0
submit q=0 code=db n=2384 p0=19 p1=2 p2=16 p3=6 rate=4/5 algo=logmap crc=poly1 crc_attach=poly1 it_max=6 snr=4.5
submit q=0 code=db n=2384 p0=19 p1=2 p2=16 p3=6 rate=6/7 algo=maxlog scale=0.75 it_max=6 snr=5.0
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 algo=logmap it_max=6 snr=0.8
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=2/5 algo=maxlog scale=0.75 it_max=6 snr=1.0
