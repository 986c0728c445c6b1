# Small blocks of different data and stop rules decoding at once keep their hard decisions apart. Each block runs
# alone first, so that the busy cycles of the four together show that they overlapped.
queue 0 setup
queue 1 setup
queue 2 setup
queue 3 setup
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 stop=none it_max=6 snr=1 seed=11
wait idle
submit q=1 k=large:128,small:64 f1=auto e=large:396,small:204 crc=poly1 stop=crc it_max=6 snr=1.5 seed=12
wait idle
submit q=2 k=large:128,small:64 f1=auto e=large:396,small:204 stop=stability it_max=8 snr=2 seed=13
wait idle
submit q=3 k=large:128,small:64 f1=auto e=large:396,small:204 crc=poly2 stop=either it_max=8 snr=2.5 seed=14
wait idle
perf report name=pack_decisions_alone save=alone
read PERF_RUNNING_MAX value=1

# The same four at once
perf clear
queue 0 pause
queue 1 pause
queue 2 pause
queue 3 pause
submit q=0 k=large:128,small:64 f1=auto e=large:396,small:204 stop=none it_max=6 snr=1 seed=11
submit q=1 k=large:128,small:64 f1=auto e=large:396,small:204 crc=poly1 stop=crc it_max=6 snr=1.5 seed=12
submit q=2 k=large:128,small:64 f1=auto e=large:396,small:204 stop=stability it_max=8 snr=2 seed=13
submit q=3 k=large:128,small:64 f1=auto e=large:396,small:204 crc=poly2 stop=either it_max=8 snr=2.5 seed=14
queue 0 resume
queue 1 resume
queue 2 resume
queue 3 resume
wait idle
perf report name=pack_decisions_together overlap_from=alone overlap_max=0.85 running_min=large:4,small:2

# K = 1,544 takes the whole array by the region cap, so it waits for the small blocks ahead of it to drain and
# the ones behind it wait for its end
queue 0 pause
queue 1 pause
queue 2 pause
submit q=0 count=2 k=large:128,small:64 f1=auto e=large:396,small:204 crc=poly1 stop=crc it_max=6 snr=1.5
submit q=1 k=1544 f1=auto e=4644 crc=poly2 stop=either it_max=6 snr=1
submit q=2 count=3 k=large:128,small:64 f1=auto e=large:396,small:204 stop=stability it_max=6 snr=2
submit q=1 k=1544 f1=auto e=4644 stop=none it_max=4 snr=1
queue 0 resume
queue 1 resume
queue 2 resume
wait idle
