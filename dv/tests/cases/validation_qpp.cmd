# Random valid QPP pairs decode, random non-permutations fail rule 6
random_qpp count=6 seed=11 k_max=2048 it_max=1
random_qpp count=6 seed=12 invalid=1
