# The mixed packed sequence of pack_mixed on seed 6
mix seed=6 blocks=60 it_max=4 min_aborted=3 min_flushed=3
