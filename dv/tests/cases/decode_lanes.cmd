# One block for every lane count P from 1 to 16, the smallest K that gives it in the large build
submit q=0 k=40 f1=auto e=132 it_max=1
submit q=0 k=64 f1=auto e=204 it_max=1
submit q=0 k=96 f1=auto e=300 it_max=1
submit q=0 k=128 f1=auto e=396 it_max=1
submit q=0 k=160 f1=auto e=492 it_max=1
submit q=0 k=192 f1=auto e=588 it_max=1
submit q=0 k=224 f1=auto e=684 it_max=1
submit q=0 k=256 f1=auto e=780 it_max=1
submit q=0 k=288 f1=auto e=876 it_max=1
submit q=0 k=320 f1=auto e=972 it_max=1
submit q=0 k=352 f1=auto e=1068 it_max=1
submit q=0 k=384 f1=auto e=1164 it_max=1
submit q=0 k=416 f1=auto e=1260 it_max=1
submit q=0 k=448 f1=auto e=1356 it_max=1
submit q=0 k=480 f1=auto e=1452 it_max=1
submit q=0 k=512 f1=auto e=1548 it_max=1
