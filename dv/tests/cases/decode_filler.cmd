# Filler bits at the start of the block
submit q=0 k=1024 f1=31 f2=64 e=3084 filler=8 it_max=3 snr=1.5
submit q=0 k=1024 f1=31 f2=64 e=2500 filler=64 rv=2 it_max=3 snr=1.5
submit q=0 k=6144 f1=263 f2=480 e=18000 filler=32 crc=poly2 stop=crc it_max=4 snr=1.0
submit q=0 k=40 f1=3 f2=10 e=100 filler=16 it_max=3 snr=2.0
submit q=0 k=512 f1=31 f2=64 e=1500 filler=504 rv=3 it_max=2 snr=2.0
