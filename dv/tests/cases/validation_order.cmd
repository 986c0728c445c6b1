# Each pair of neighbouring rules broken together: the lower rule gives the reason
submit q=0 op=3 k=44 f1=3 f2=10 e=132 expect=invalid:1
submit q=0 k=40 f1=4 f2=11 e=132 expect=invalid:3
submit q=0 k=40 f1=3 f2=41 e=132 expect=invalid:4
submit q=0 k=40 f1=45 f2=10 e=132 expect=invalid:5
submit q=0 k=40 f1=5 f2=10 e=39 expect=invalid:6
submit q=0 k=40 f1=3 f2=10 e=39 crc=3 expect=invalid:7
submit q=0 k=40 f1=3 f2=10 e=132 harq=3 filler=40 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 filler=40 ncb=39 expect=invalid:9
submit q=0 k=40 f1=3 f2=10 e=132 ncb=39 it_max=0 expect=invalid:10
submit q=0 k=40 f1=3 f2=10 e=132 it_max=0 scale=17 expect=invalid:11
submit q=0 k=40 f1=3 f2=10 e=132 scale=17 out=0x7F0020 expect=invalid:12

# Encode ops skip rules 11 and 12 but keep rule 8 for their reserved codes and bits
submit q=1 op=enc k=40 f1=3 f2=10 e=132 it_max=0 scale=17 out=0x7F0420 expect=invalid:13
submit q=1 op=enc k=40 f1=3 f2=10 e=132 in=0x7F0810 expect=invalid:13
submit q=1 op=enc k=40 f1=3 f2=10 e=132 crc=3 expect=invalid:8
submit q=1 op=enc k=40 f1=3 f2=10 e=132 harq=3 expect=invalid:8
submit q=1 op=enc k=40 f1=3 f2=10 e=132 rsvd=9:8 expect=invalid:8
submit q=1 op=enc k=40 f1=3 f2=10 e=132 rsvd=11:31 expect=invalid:8
submit q=1 op=enc k=40 f1=3 f2=10 e=132 rsvd=4:21 expect=invalid:8

# Address bits 63:40 are reserved even where the job does not use the address
submit q=0 k=40 f1=3 f2=10 e=132 harq=none rsvd=9:8 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 harq=store rsvd=9:31 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 harq=none rsvd=11:8 expect=invalid:8

# Reserved bits the rule table does not reach elsewhere
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=0:15 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=1:31 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=2:13 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=2:29 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=3:31 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=4:23 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=5:31 expect=invalid:8
submit q=0 k=40 f1=3 f2=10 e=132 rsvd=14:5 expect=invalid:8

# K beyond the 6,144 limit in the 13-bit field
submit q=0 k=8184 f1=3 f2=10 e=30000 expect=invalid:2
submit q=0 k=8191 f1=3 f2=10 e=30000 expect=invalid:2
submit q=0 k=6144 f1=263 f2=480 e=18444 ncb=18529 expect=invalid:10
submit q=0 k=40 f1=3 f2=10 e=132 it_min=15 it_max=14 expect=invalid:11

# Edge values that pass
submit q=0 k=40 f1=39 f2=30 e=132 it_max=2
submit q=0 k=40 f1=1 f2=0 e=132 it_max=2
submit q=0 k=40 f1=3 f2=10 e=40 it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 scale=0 it_min=15 it_max=15
submit q=0 k=40 f1=3 f2=10 e=132 harq=store harq_in=0x7F1008 it_max=2
submit q=0 k=6144 f1=263 f2=480 e=18444 ncb=18528 it_max=1
submit q=1 op=enc k=40 f1=39 f2=30 e=132 rv=1
submit q=1 op=enc k=40 f1=1 f2=0 e=40 rv=2

# Tags in all 16 bits, on a valid and an INVALID record
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2 tag=0xFFFF
submit q=1 op=enc k=40 f1=3 f2=10 e=39 tag=0x8001 expect=invalid:7
