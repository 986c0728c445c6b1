# QSTAT_BITS growing by 2N for each OK duo-binary decode record, CRC failures included, and by nothing for
# encode, INVALID and ABORTED records of the mode
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4

# 2 x (24 + 752 + 2400) = 6352 bits
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=1/3 it_max=2 snr=3.0
submit q=0 code=db n=752 p0=19 p1=376 p2=224 p3=600 rate=1/2 algo=maxlog scale=0.75 it_max=2 snr=3.0
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=2/3 it_max=2 snr=5.0
wait idle
qstat check q=0
read QSTAT_BITS_LO(0) value=6352
read QSTAT_BITS_HI(0) value=0
read QSTAT_OK(0) value=3
read QSTAT_ITERATIONS(0) value=6

# A CRC failure adds its 424 bits, encode and INVALID records add none, and an LTE block adds K
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 crc=poly1 crc_attach=poly2 stop=crc it_max=2 snr=6.0
submit q=0 op=enc code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=2/5
submit q=0 code=db n=2380 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 e=100 expect=invalid:18
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
wait idle
qstat check q=0
read QSTAT_BITS_LO(0) value=6816
read QSTAT_OK(0) value=5
read QSTAT_CRC_FAIL(0) value=1
read QSTAT_INVALID(0) value=2
read QSTAT_ITERATIONS(0) value=10

# An aborted block adds nothing, the block after it adds 2N
perf clear
submit q=1 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=1/3 it_max=15 expect=aborted
poll PERF_BUSY above=400
queue 1 abort
submit q=1 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/3 it_max=3 snr=3.0
wait idle
qstat check q=1
read QSTAT_ABORTED(1) value=1
read QSTAT_BITS_LO(1) value=96
read QSTAT_ITERATIONS(1) value=3

# The count restarts at a clear
qstat clear q=0
submit q=0 code=db n=864 p0=19 p1=2 p2=16 p3=6 rate=3/4 it_max=2 snr=5.0
wait idle
qstat check q=0
read QSTAT_BITS_LO(0) value=1728
