# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=7 steps=600 k_max=6144
