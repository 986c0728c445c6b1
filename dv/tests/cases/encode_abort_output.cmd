# Aborts swept over one encode job's run, into its output writes
memory latency=300
queue 0 setup sq=4 cq=4

# Long write responses hold the job after its last output burst
enc abort_sweep q=0 k=6144 f1=263 f2=480 e=40000 rv=2 step=400 fine_step=40 fine_span=900 tag=1000 min_aborted=4 min_tail=3

# Write data slower than bit selection, so output beats are still queued when selection ends
memory latency=100 stall=85
enc abort_sweep q=0 k=6144 f1=263 f2=480 e=40000 rv=1 step=400 fine_step=50 fine_span=900 tag=2000 min_aborted=4 min_output=4
