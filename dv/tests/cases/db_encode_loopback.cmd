# Duo-binary encode jobs whose output goes through an AWGN channel into decode jobs of the same block
queue 0 setup
queue 1 setup
submit q=0 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 crc_attach=poly1 tag=20
submit q=0 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/2 crc_attach=poly1 tag=21
submit q=0 op=enc code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=2/3 crc_attach=poly2 tag=22
submit q=0 op=enc code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=6/7 crc_attach=poly1 tag=23
submit q=1 llr_from=encode:20 crc=poly1 stop=crc snr=2.0 seed=81
submit q=1 llr_from=encode:21 crc=poly1 stop=crc snr=5.0 seed=82
submit q=1 llr_from=encode:22 crc=poly2 stop=crc snr=5.0 seed=83
submit q=1 llr_from=encode:23 crc=poly1 stop=crc snr=7.0 seed=84
