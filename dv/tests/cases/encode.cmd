known_issue the encoder is not built yet
watchdog 30000
submit q=0 op=enc k=1024 f1=31 f2=64 e=3200 rv=0
submit q=0 op=enc k=40 f1=3 f2=10 e=150 rv=3
submit q=0 op=enc k=6144 f1=263 f2=480 e=9000 rv=2 filler=16
