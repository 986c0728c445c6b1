# LLR reads begin for decode jobs with E up to 2^20 - 1, and the jobs are then aborted in rate recovery.
# The 4,000-cycle bound is the testbench's own, for an idle block behind the 30-cycle memory.
queue 0 setup sq=3 cq=3
submit q=0 k=40 f1=3 f2=10 e=1048544 rv=1 it_max=2 expect=aborted
wait read_beats=1 id=1 timeout=4000
queue 0 abort
wait idle
submit q=0 k=40 f1=3 f2=10 e=1048575 rv=1 it_max=2 expect=aborted
wait read_beats=1 id=1 timeout=4000
queue 0 abort
wait idle
submit q=0 k=6144 f1=263 f2=480 e=1048575 rv=2 harq=store it_max=2 expect=aborted
wait read_beats=1 id=1 timeout=4000
queue 0 abort
