# Duo-binary encode jobs across N and every rate against the model, on four queues
queue 0 setup
queue 1 setup
queue 2 setup
queue 3 setup
submit q=0 op=enc code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3
submit q=0 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/3
submit q=0 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=2/5
submit q=0 op=enc code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/2
submit q=0 op=enc code=db n=212 p0=13 p1=106 p2=108 p3=2 y_pattern=1 y_period=2 w_pattern=0

# Every standard rate at N = 752
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/3
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/5
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/2
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=2/3
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=3/4
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=4/5
submit q=1 op=enc code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=6/7

# The largest sizes, edge patterns, and LTE encode jobs between them
submit q=2 op=enc code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=6/7
submit q=2 op=enc code=db n=2368 p0=53 p1=66 p2=24 p3=2 rate=1/3
submit q=2 op=enc code=db n=2384 p0=19 p1=2 p2=16 p3=6 rate=3/4
submit q=2 op=enc code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3
submit q=2 op=enc k=1024 f1=31 f2=64 e=3200 rv=0
submit q=2 op=enc code=db n=2400 p0=53 p1=66 p2=24 p3=2 y_pattern=0x8001 y_period=16 w_pattern=0x5 w_period=3
submit q=2 op=enc k=40 f1=3 f2=10 e=150 rv=3
submit q=2 op=enc code=db n=864 p0=19 p1=2 p2=16 p3=6 y_pattern=0 w_pattern=0xFFFF w_period=16

# N with every residue mod 7 that has a circulation state
submit q=3 op=enc code=db n=36 p0=2 p1=1 p2=2 p3=3 rate=1/3
submit q=3 op=enc code=db n=40 p0=3 p1=0 p2=0 p3=0 rate=1/3
submit q=3 op=enc code=db n=60 p0=7 p1=0 p2=0 p3=0 rate=1/3
submit q=3 op=enc code=db n=64 p0=7 p1=34 p2=32 p3=2 rate=1/3
submit q=3 op=enc code=db n=72 p0=11 p1=6 p2=0 p3=6 rate=1/3
submit q=3 op=enc code=db n=80 p0=3 p1=0 p2=0 p3=0 rate=1/3

# INVALID encode records carry the encode bit
submit q=3 op=enc code=db n=2380 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=3 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 e=100 expect=invalid:18
