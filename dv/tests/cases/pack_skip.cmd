# A whole-array job that fails in rate recovery, or is aborted, behind a long packed block takes no group and
# is reported at once, so the small blocks behind it decode beside the packed block before it ends
queue 0 setup
queue 1 setup
queue 2 setup
perf clear
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 stop=none it_max=15 seed=41
inject llr resp=slverr
submit q=1 k=6144 f1=263 f2=480 e=18444 it_max=6 expect=dma_error:1
submit q=2 count=3 k=large:128,small:64 f1=auto e=large:396,small:204 it_max=6 seed=42
wait completions=4
check_pending q=0 value=1
wait idle
perf report name=pack_skip_error running_min=2

# The same with an abort of the whole-array job once it has left rate recovery
perf clear
submit q=0 code=db n=212 p0=13 p1=106 p2=108 p3=2 rate=1/3 stop=none it_max=15 seed=43
submit q=1 k=6144 f1=263 f2=480 e=18444 it_max=6 expect=aborted
submit q=2 count=3 k=large:128,small:64 f1=auto e=large:396,small:204 it_max=6 seed=45
wait 3000
queue 1 abort
wait completions=9
check_pending q=0 value=1
wait idle
perf report name=pack_skip_abort running_min=2
