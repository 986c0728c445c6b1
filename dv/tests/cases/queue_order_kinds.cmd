# Records of one queue keep acceptance order across pipelines: every kind queued behind a long decode
queue 0 setup sq=4 cq=4
queue 1 setup sq=4 cq=4
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=15
submit q=0 op=enc k=40 f1=3 f2=10 e=132 rv=1
submit q=0 k=40 f1=4 f2=10 e=132 expect=invalid:3
inject desc resp=slverr
submit q=0 k=40 f1=3 f2=10 e=132 expect=fetch_error
inject in resp=slverr
submit q=0 op=enc k=512 f1=31 f2=64 e=1548 expect=dma_error:5
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
submit q=0 op=enc k=6144 f1=263 f2=480 e=18444 rv=2

# Meanwhile records of another queue that need no pipeline are not held back
wait 2000
submit q=1 k=40 f1=4 f2=10 e=132 expect=invalid:3
submit q=1 op=enc k=40 f1=3 f2=10 e=39 expect=invalid:7
wait completions=2
check_pending q=0 value=7
check_pending q=1 value=0
wait idle

# An encode job ahead of decode jobs
submit q=0 op=enc k=6144 f1=263 f2=480 e=60000 rv=0
submit q=0 count=3 k=40 f1=3 f2=10 e=132 it_max=1
