# Whole-array and packed blocks of both codes in turn, each kind from its smallest size to its largest, over
# every queue with fences, aborts and flushes
mix seed=1 blocks=60 it_max=4 min_aborted=3 min_flushed=3
