# Reads hold the last snapshot of their own queue, whatever the live counters do
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
submit q=1 count=2 k=40 f1=3 f2=10 e=132 noiseless=1 it_max=2
submit q=0 count=2 k=40 f1=3 f2=10 e=132 noiseless=1 it_max=2
wait idle
qstat check q=1
read QSTAT_OK(1) value=2
read QSTAT_BITS_LO(1) value=80
read QSTAT_ITERATIONS(1) value=4
read QSTAT_OK(0) value=0
read QSTAT_BITS_LO(0) value=0

# Records after the snapshot stay out of it until the next one
submit q=1 count=3 k=48 f1=5 f2=12 e=200 noiseless=1 it_max=3
submit q=1 k=40 f1=4 f2=10 e=132 expect=invalid:3
wait idle
read QSTAT_OK(1) value=2
read QSTAT_INVALID(1) value=0
read QSTAT_BITS_LO(1) value=80
read QSTAT_ITERATIONS(1) value=4
qstat check q=1
read QSTAT_OK(1) value=5
read QSTAT_INVALID(1) value=1
read QSTAT_BITS_LO(1) value=224
read QSTAT_ITERATIONS(1) value=13

# Clear alone restarts the live counters and leaves the snapshot as it was
qstat clear q=1 snapshot=0
read QSTAT_OK(1) value=5
read QSTAT_INVALID(1) value=1
submit q=1 k=40 f1=3 f2=10 e=132 noiseless=1 it_max=2
wait idle
read QSTAT_OK(1) value=5
qstat check q=1
read QSTAT_OK(1) value=1
read QSTAT_INVALID(1) value=0
read QSTAT_BITS_LO(1) value=40
read QSTAT_ITERATIONS(1) value=2

# Snapshot and clear together: the snapshot keeps the count before the clear
qstat clear q=1
read QSTAT_OK(1) value=1
qstat check q=1
read QSTAT_OK(1) value=0
read QSTAT_BITS_LO(1) value=0
qstat check q=0
read QSTAT_OK(0) value=2
