# Smallest block, one lane and one window
submit q=0 k=40 f1=3 f2=10 e=132 noiseless=1 it_max=1
submit q=0 k=40 f1=3 f2=10 e=132 it_max=4 snr=2.0
submit q=0 k=40 f1=3 f2=10 e=132 algo=maxlog scale=0.75 it_max=4 snr=2.0
submit q=0 k=40 f1=3 f2=10 e=60 rv=2 it_max=3 snr=3.0
