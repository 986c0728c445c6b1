# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=7 steps=1000 k_max=6144 min_aborted=3 min_flushed=3
