# Every lane count of the large build, more iterations
submit q=0 k=40 f1=3 f2=10 e=132 it_max=8 snr=1.0
submit q=0 k=64 f1=auto e=204 it_max=8
submit q=0 k=72 f1=auto e=228 it_max=8
submit q=0 k=96 f1=auto e=300 it_max=8
submit q=0 k=120 f1=auto e=372 it_max=8
submit q=0 k=256 f1=auto e=780 it_max=8
submit q=0 k=1000 f1=auto e=3012 it_max=8
submit q=0 k=2016 f1=auto e=6060 it_max=8 algo=maxlog scale=0.75
submit q=0 k=3200 f1=auto e=9612 it_max=8
submit q=0 k=4600 f1=auto e=13812 it_max=8
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=8 snr=0.6
submit q=0 k=6136 f1=auto e=18420 it_max=8 snr=0.6
submit q=0 k=6120 f1=auto e=18372 it_max=8 snr=0.6 algo=maxlog scale=0.75
submit q=0 k=6104 f1=auto e=18324 it_max=8 snr=0.6
submit q=0 k=6040 f1=auto e=18132 it_max=8 snr=0.6
