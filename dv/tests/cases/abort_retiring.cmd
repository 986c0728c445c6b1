# Abort of a block that has left the array and is in its final CRC pass, so it completes normally
queue 0 setup sq=4 cq=4
queue 2 setup sq=4 cq=4
perf clear
submit q=2 k=6144 f1=263 f2=480 e=18444 crc=poly2 it_max=2 expect=retire
poll PERF_BLOCKS above=0
queue 2 abort
submit q=2 k=512 f1=31 f2=64 e=1548 it_max=2
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=3
wait idle
