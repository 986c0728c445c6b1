# The largest E, 2^20 - 1 LLR values, combined into a K = 40 and a K = 6,144 block. Read in whole bus
# beats, the LLR buffer then spans 2^20 bytes, one beat more than for E = 2^20 - 32 (large build) or
# 2^20 - 16 (small build).
watchdog 1500000
queue 0 setup sq=3 cq=3
submit q=0 k=40 f1=3 f2=10 e=1048575 rv=1 harq=store it_max=2 snr=-10
submit q=0 k=6144 f1=263 f2=480 e=1048575 rv=3 harq=store it_max=2 snr=-8
