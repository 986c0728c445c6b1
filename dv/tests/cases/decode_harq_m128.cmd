# HARQ input bytes of -128 are combined as -127
submit q=0 k=1024 f1=31 f2=64 e=3084 rv=0 harq=combine harq_m128=3 it_max=3 snr=1.0
submit q=0 k=2048 f1=31 f2=64 e=1500 rv=2 harq=combine harq_m128=1 harq_out=same it_max=2 snr=1.0
submit q=0 k=6144 f1=263 f2=480 e=20000 rv=3 harq=combine harq_m128=5 it_max=2 snr=1.0
