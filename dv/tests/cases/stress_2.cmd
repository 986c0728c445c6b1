# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=2 steps=250 k_max=1024 min_aborted=3 min_flushed=3
