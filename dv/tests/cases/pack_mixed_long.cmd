# The mixed packed sequence over 400 blocks, so the walk visits about seven times as many sizes of each kind
mix seed=7 blocks=400 it_max=4 min_aborted=20 min_flushed=20
