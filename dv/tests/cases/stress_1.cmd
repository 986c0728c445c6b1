# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=1 steps=250
