# Completions of one queue never wait for a long decode of another queue
queue 0 setup sq=3 cq=3
queue 3 setup sq=3 cq=3
perf clear
submit q=0 k=6144 f1=263 f2=480 e=18444 it_max=8
poll PERF_BUSY above=50
submit q=3 k=1024 f1=30 f2=64 e=3084 expect=invalid:3
inject desc resp=slverr
submit q=3 k=1024 f1=31 f2=64 e=3084 expect=fetch_error
wait completions=2
check_pending q=0 value=1
check_pending q=3 value=0
submit q=3 k=40 f1=3 f2=10 e=132 it_max=2
