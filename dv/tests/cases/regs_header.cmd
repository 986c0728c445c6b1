# Register header against the block: every named register, field and reset value, then records read through it
header registers
header records
submit q=0 k=40 f1=3 f2=10 e=132 noiseless=1 it_max=1 tag=0x1234
submit q=0 k=1024 f1=31 f2=64 e=3100 crc=poly1 stop=crc it_max=6 snr=1.5
submit q=1 k=40 f1=4 f2=10 e=132 expect=invalid:3 tag=0xBEEF
submit q=1 op=enc k=1024 f1=31 f2=64 e=3200 rv=2
submit q=0 k=6144 f1=263 f2=480 e=18444 harq=store algo=maxlog scale=0.75 it_max=3 snr=1.0
wait idle
header count min=5
