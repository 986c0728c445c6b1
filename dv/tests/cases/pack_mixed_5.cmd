# The mixed packed sequence of pack_mixed on seed 5
mix seed=5 blocks=60 it_max=4 min_aborted=3 min_flushed=3
