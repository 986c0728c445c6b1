# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=2 steps=250 k_max=1024
