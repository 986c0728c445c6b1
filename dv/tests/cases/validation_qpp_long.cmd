random_qpp count=40 seed=21 it_max=2
random_qpp count=40 seed=22 invalid=1
