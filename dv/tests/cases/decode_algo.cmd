# Algorithms and extrinsic scales
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=logmap scale=1 it_max=4 snr=0.8
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=maxlog scale=0.75 it_max=4 snr=0.8
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=maxlog scale=1 it_max=4 snr=0.8
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=logmap scale=0.5 it_max=4 snr=0.8
submit q=0 k=2048 f1=31 f2=64 e=6156 algo=logmap scale=0 it_max=4 snr=0.8
submit q=0 k=512 f1=31 f2=64 e=1548 algo=logmap scale=13 it_max=4 snr=10
