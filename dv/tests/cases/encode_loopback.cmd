# Encode jobs whose output goes through an AWGN channel into decode jobs of the same block
queue 0 setup
queue 1 setup
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=0 crc_attach=poly1 tag=10
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=2 crc_attach=poly2 tag=11
submit q=0 op=enc k=512 f1=31 f2=64 e=1400 rv=1 ncb=1200 filler=40 crc_attach=poly1 tag=12
submit q=0 op=enc k=40 f1=3 f2=10 e=400 rv=3 crc_attach=poly1 tag=13
submit q=1 llr_from=encode:10 crc=poly1 stop=crc snr=2.0 seed=71
submit q=1 llr_from=encode:11 crc=poly2 stop=crc snr=1.2 seed=72
submit q=1 llr_from=encode:12 crc=poly1 stop=crc snr=3.0 seed=73
submit q=1 llr_from=encode:13 crc=poly1 stop=crc snr=3.0 seed=74
