# Random traffic with pause, resume, weights, flush, abort, fences, tables and ring moves
stress seed=3 steps=250
