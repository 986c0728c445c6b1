# Every LTE block size through the encoder, with rv, E, Ncb and filler varied
queue 0 setup sq=6 cq=6
queue 1 setup sq=6 cq=6
enc every_k q=0 seed=1
enc every_k q=1 seed=500
