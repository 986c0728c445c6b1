# Neighbouring duo-binary rules broken together: the earlier one in the order wins
submit q=0 op=2 code=db n=28 p0=3 expect=invalid:1
submit q=0 code=db n=28 p0=28 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=48 p0=48 p1=24 p2=0 p3=24 y_pattern=0x3 y_period=1 expect=invalid:15
submit q=0 code=db n=48 p0=2 p1=24 p2=0 p3=24 y_pattern=0x3 y_period=1 expect=invalid:16
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 y_pattern=0x3 y_period=1 e=287 expect=invalid:17
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 e=287 crc=3 expect=invalid:18
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 e=287 rsvd=5:30 expect=invalid:18
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 crc=3 harq=store expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=15:12 rv=1 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rv=1 it_max=0 expect=invalid:19
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 ncb=100 scale=17 expect=invalid:19
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 it_max=0 scale=17 expect=invalid:11
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 scale=17 out=0x7F0020 expect=invalid:12

# Everything broken at once, and N and P0 in the whole 13-bit field
submit q=0 op=3 code=db n=0 p0=8191 e=1 crc=3 harq=store scale=20 expect=invalid:1
submit q=0 code=db n=8188 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=48 p0=8191 p1=24 p2=0 p3=24 expect=invalid:15

# An encode job ignores the decode-only fields (rules 11 and 12, harq, algo, crc and stop)
submit q=0 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 it_max=0 it_min=15 scale=31 algo=maxlog crc=poly2 stop=either harq=combine harq_in=0x7F6004
submit q=0 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=2/5 harq=store
