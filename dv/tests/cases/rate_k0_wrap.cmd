# rv 3 with Ncb just above a multiple of 8R puts k0 past Ncb, so bit selection starts at k0 mod Ncb.
# For K = 40 and Ncb = 49, k0 = 2 (2 ceil(49/16) 3 + 2) = 52, which starts the walk at position 3.
queue 0 setup
queue 1 setup
submit q=0 op=enc k=40 f1=3 f2=10 e=200 rv=3 ncb=49 tag=1
submit q=0 op=enc k=48 f1=7 f2=12 e=49 rv=3 ncb=51 tag=2
submit q=0 op=enc k=72 f1=7 f2=18 e=300 rv=3 ncb=73 tag=3
submit q=0 op=enc k=64 f1=7 f2=16 e=77 rv=3 ncb=77 tag=4
submit q=0 op=enc k=96 f1=11 f2=24 e=150 rv=3 ncb=103 filler=8 tag=5
submit q=0 op=enc k=128 f1=15 f2=32 e=1000 rv=3 ncb=128 tag=6

# k0 equal to Ncb
submit q=0 op=enc k=40 f1=3 f2=10 e=60 rv=3 ncb=52 tag=7
submit q=0 op=enc k=104 f1=7 f2=26 e=500 rv=3 ncb=104 tag=8
wait idle

# Rate recovery of the same walks. Ncb this close to K leaves out part of the block, so these
# decodes are compared with the model but cannot give the block back.
submit q=1 k=40 f1=3 f2=10 e=200 rv=3 ncb=49 noiseless=1 it_max=4 tag=11
submit q=1 k=72 f1=7 f2=18 e=300 rv=3 ncb=73 it_max=4 snr=3 tag=12
submit q=1 k=128 f1=15 f2=32 e=1000 rv=3 ncb=129 harq=store it_max=4 tag=13
submit q=1 k=96 f1=11 f2=24 e=150 rv=3 ncb=99 filler=8 harq=combine harq_src=tx it_max=4 tag=14
submit q=1 k=64 f1=7 f2=16 e=64 rv=3 ncb=74 it_max=2 tag=15
