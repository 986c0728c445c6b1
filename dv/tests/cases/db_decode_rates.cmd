# Every standard rate in both algorithms at N = 752, and at N = 212 on one lane
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 algo=logmap it_max=4 snr=1.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/5 algo=logmap it_max=4 snr=1.5
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/2 algo=logmap it_max=4 snr=2.5
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/3 algo=logmap it_max=4 snr=4.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=3/4 algo=logmap it_max=4 snr=5.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=4/5 algo=logmap it_max=4 snr=5.5
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=6/7 algo=logmap it_max=4 snr=6.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3 algo=maxlog scale=0.75 it_max=4 snr=1.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/5 algo=maxlog scale=0.75 it_max=4 snr=1.5
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/2 algo=maxlog scale=0.75 it_max=4 snr=2.5
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/3 algo=maxlog scale=0.75 it_max=4 snr=4.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=3/4 algo=maxlog scale=0.75 it_max=4 snr=5.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=4/5 algo=maxlog scale=0.75 it_max=4 snr=5.5
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=6/7 algo=maxlog scale=0.75 it_max=4 snr=6.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 it_max=4 snr=1.5
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=2/5 it_max=4 snr=2.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/2 it_max=4 snr=3.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=2/3 it_max=4 snr=4.5
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=3/4 it_max=4 snr=5.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=4/5 it_max=4 snr=5.5
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=6/7 it_max=4 snr=6.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 algo=maxlog scale=0.75 it_max=4 snr=1.5
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=2/5 algo=maxlog scale=0.75 it_max=4 snr=2.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/2 algo=maxlog scale=0.75 it_max=4 snr=3.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=2/3 algo=maxlog scale=0.75 it_max=4 snr=4.5
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=3/4 algo=maxlog scale=0.75 it_max=4 snr=5.0
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=4/5 algo=maxlog scale=0.75 it_max=4 snr=5.5
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=6/7 algo=maxlog scale=0.75 it_max=4 snr=6.0

# Patterns of the longest period, and Y and W periods that differ
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 y_pattern=0x8001 y_period=16 w_pattern=0x5 w_period=3 it_max=4 snr=3.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 y_pattern=0 w_pattern=0xFFFF w_period=16 it_max=4 snr=2.5
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 y_pattern=0x6 y_period=5 w_pattern=0x1 w_period=7 algo=maxlog scale=0.75 it_max=4 snr=4.0
