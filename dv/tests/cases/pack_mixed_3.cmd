# The mixed packed sequence of pack_mixed on seed 3
mix seed=3 blocks=60 it_max=4 min_aborted=3 min_flushed=3
