# Every redundancy version, full circular buffer
submit q=0 k=1024 f1=31 f2=64 e=2000 rv=0 it_max=3 snr=2.0
submit q=0 k=1024 f1=31 f2=64 e=2000 rv=1 it_max=3 snr=2.0
submit q=0 k=1024 f1=31 f2=64 e=2000 rv=2 it_max=3 snr=2.0
submit q=0 k=1024 f1=31 f2=64 e=2000 rv=3 it_max=3 snr=2.0

# rv=3 with heavy puncturing wraps past the end of the buffer
submit q=0 k=6144 f1=263 f2=480 e=6200 rv=3 it_max=3 snr=4.0
submit q=0 k=1024 f1=31 f2=64 e=1100 rv=3 it_max=3 snr=4.0 algo=maxlog scale=0.75

# E above Kw repeats positions
submit q=0 k=1024 f1=31 f2=64 e=5000 rv=0 it_max=3 snr=0.5
submit q=0 k=40 f1=3 f2=10 e=400 rv=1 it_max=3 snr=0.5

# Limited buffer, Ncb between K and Kw
submit q=0 k=1024 f1=31 f2=64 e=2500 rv=2 ncb=2000 it_max=3 snr=2.0
submit q=0 k=1024 f1=31 f2=64 e=2500 rv=3 ncb=1024 it_max=3 snr=2.0
