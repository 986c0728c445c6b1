# The largest E, many passes over a K=40 circular buffer and over a short Ncb
watchdog 1000000
submit q=0 op=enc k=40 f1=3 f2=10 e=1048575 rv=3
submit q=1 op=enc k=6144 f1=263 f2=480 e=1048575 rv=1 ncb=7000 filler=40
