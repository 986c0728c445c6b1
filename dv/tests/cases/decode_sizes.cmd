# Block sizes across the lane counts of both builds
submit q=0 k=48 f1=auto e=156 it_max=2
submit q=0 k=56 f1=auto e=180 it_max=2
submit q=0 k=64 f1=auto e=204 it_max=2 algo=maxlog scale=0.75
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=2
submit q=0 k=6136 f1=auto e=18420 it_max=2
submit q=0 k=6120 f1=auto e=18372 it_max=2 algo=maxlog scale=0.75
submit q=0 k=6104 f1=auto e=18324 it_max=2
submit q=0 k=6040 f1=auto e=18132 it_max=2
