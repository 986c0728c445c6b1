# Every N that the mode accepts through the encoder, with drawn ARP parameters and the rates in turn
queue 0 setup sq=5 cq=5
enc every_n q=0 seed=5
