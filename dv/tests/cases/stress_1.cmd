# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=1 steps=250 min_aborted=3 min_flushed=3
