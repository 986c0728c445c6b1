# The mixed packed sequence of pack_mixed on seed 4, over 80 blocks
mix seed=4 blocks=80 it_max=4 min_aborted=3 min_flushed=3
