# One case per rule, in the order of the validation table
submit q=0 op=2 k=40 f1=3 f2=10 e=132 expect=invalid:1
submit q=0 op=15 k=40 f1=3 f2=10 e=132 expect=invalid:1
submit q=0 k=44 f1=3 f2=10 e=132 expect=invalid:2
submit q=0 k=32 f1=3 f2=10 e=132 expect=invalid:2
submit q=0 k=6152 f1=3 f2=10 e=18500 expect=invalid:2
submit q=0 k=0 f1=3 f2=10 e=132 expect=invalid:2
submit q=0 k=40 f1=4 f2=10 e=132 expect=invalid:3
submit q=0 k=40 f1=3 f2=11 e=132 expect=invalid:4
submit q=0 k=40 f1=41 f2=10 e=132 expect=invalid:5
submit q=0 k=40 f1=3 f2=40 e=132 expect=invalid:5
submit q=0 k=6136 f1=1 f2=2 e=18420 expect=invalid:6
submit q=0 k=40 f1=5 f2=10 e=132 expect=invalid:6
submit q=0 k=40 f1=3 f2=10 e=39 expect=invalid:7
submit q=0 k=40 f1=3 f2=10 e=132 crc=3 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 harq=3 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=0:14 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=0:15 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=1:13 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=3:20 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=4:15 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=5:0 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=7:8 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=13:31 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=15:0 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 filler=40 expect=invalid:9
submit q=0 k=40 f1=3 f2=10 e=132 ncb=39 expect=invalid:10
submit q=0 k=40 f1=3 f2=10 e=132 ncb=193 expect=invalid:10
submit q=0 k=40 f1=3 f2=10 e=132 it_max=0 expect=invalid:11
submit q=0 k=40 f1=3 f2=10 e=132 it_min=5 it_max=4 expect=invalid:11
submit q=0 k=40 f1=3 f2=10 e=132 scale=17 expect=invalid:12
submit q=0 k=40 f1=3 f2=10 e=132 out=0x7F0020 expect=invalid:13
submit q=0 k=40 f1=3 f2=10 e=132 llr=0x7F1001 expect=invalid:13
submit q=0 k=40 f1=3 f2=10 e=132 harq=combine harq_in=0x7F2010 expect=invalid:13
submit q=0 k=40 f1=3 f2=10 e=132 harq=store harq_out=0x7F3008 expect=invalid:13

# The first failing rule wins
submit q=0 k=44 f1=4 f2=11 e=10 expect=invalid:2
submit q=0 k=40 f1=4 f2=10 e=10 scale=20 expect=invalid:3
submit q=0 k=40 f1=3 f2=10 e=10 filler=50 expect=invalid:7
submit q=0 k=40 f1=3 f2=10 e=132 filler=41 it_max=0 expect=invalid:9

# Edge values that pass: unused HARQ addresses need no alignment, Ncb = Kw, scale 16
submit q=0 k=40 f1=3 f2=10 e=132 harq=none harq_in=0x7F4004 harq_out=0x7F5002 it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 ncb=192 it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 ncb=40 it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 scale=16 it_min=2 it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 filler=39 it_max=2
