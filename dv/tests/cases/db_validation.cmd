# One case per duo-binary rule, in the order in which the rules are checked
submit q=0 op=2 code=db n=48 p0=13 p1=24 p2=0 p3=24 expect=invalid:1
submit q=0 op=15 code=db n=48 p0=13 p1=24 p2=0 p3=24 expect=invalid:1

# N a multiple of 4 from 24 to 2,400 and not of 7
submit q=0 code=db n=28 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=56 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=2380 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=2404 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=20 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=26 p0=3 p1=0 p2=0 p3=0 expect=invalid:14
submit q=0 code=db n=0 p0=0 p1=0 p2=0 p3=0 expect=invalid:14

# P0 to P3 below N
submit q=0 code=db n=48 p0=48 p1=24 p2=0 p3=24 expect=invalid:15
submit q=0 code=db n=48 p0=13 p1=48 p2=0 p3=24 expect=invalid:15
submit q=0 code=db n=48 p0=13 p1=24 p2=48 p3=24 expect=invalid:15
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=48 expect=invalid:15

# gcd(P0, N/4) = 1 and the four class values distinct
submit q=0 code=db n=48 p0=2 p1=24 p2=0 p3=24 expect=invalid:16
submit q=0 code=db n=36 p0=3 p1=1 p2=2 p3=3 expect=invalid:16
submit q=0 code=db n=36 p0=2 p1=0 p2=0 p3=0 expect=invalid:16
submit q=0 code=db n=36 p0=2 p1=1 p2=2 p3=2 expect=invalid:16
submit q=0 code=db n=48 p0=13 p1=24 p2=1 p3=24 expect=invalid:16

# Pattern bits at or above their period
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 y_pattern=0x3 y_period=1 expect=invalid:17
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 w_pattern=0x11 w_period=4 expect=invalid:17

# E against the count of the patterns
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 e=287 expect=invalid:18
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 e=289 expect=invalid:18
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rate=1/2 e=288 expect=invalid:18

# Reserved codes and bits, also those of word 5 and the pattern words that the mode leaves free
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 crc=3 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 harq=3 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=0:14 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=1:13 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=2:29 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=3:20 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=4:15 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=5:13 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=5:29 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=7:8 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=9:8 expect=invalid:8
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rsvd=15:8 expect=invalid:8

# HARQ, rv, F and Ncb, which the mode does not have
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 harq=store expect=invalid:19
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 harq=combine expect=invalid:19
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 rv=1 expect=invalid:19
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 filler=1 expect=invalid:19
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 ncb=1 expect=invalid:19
submit q=0 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 rv=2 expect=invalid:19

# Iterations, scale and alignment as for the LTE code
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 it_max=0 expect=invalid:11
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 it_min=5 it_max=4 expect=invalid:11
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 scale=17 expect=invalid:12
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 out=0x7F0020 expect=invalid:13
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 llr=0x7F1001 expect=invalid:13
submit q=0 op=enc code=db n=48 p0=13 p1=24 p2=0 p3=24 in=0x7F2008 expect=invalid:13

# Accepted: gcd(P0, N) = 2 with gcd(P0, N/4) = 1, the smallest and largest N, unused HARQ
# addresses unaligned, and N and P0 that LTE rules 2 and 3 would refuse
submit q=0 code=db n=36 p0=2 p1=1 p2=2 p3=3 it_max=3 snr=2.0
submit q=0 code=db n=24 p0=5 p1=0 p2=0 p3=0 rate=6/7 it_max=3 snr=6.0
submit q=0 code=db n=2400 p0=53 p1=66 p2=24 p3=2 rate=6/7 it_max=2 snr=6.0
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 harq=none harq_in=0x7F4004 harq_out=0x7F5002 it_max=2
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 scale=16 it_min=2 it_max=2
submit q=0 code=db n=48 p0=13 p1=24 p2=0 p3=24 y_pattern=0x8000 y_period=16 w_pattern=0 it_max=2 snr=3.0
