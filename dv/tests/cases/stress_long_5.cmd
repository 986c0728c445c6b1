# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=5 steps=600 k_max=6144
