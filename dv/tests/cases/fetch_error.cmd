# A descriptor read error completes FETCH_ERROR in its turn, and the queue goes on
queue 0 setup
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=2
inject desc resp=slverr
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=2 expect=fetch_error
submit q=0 k=512 f1=31 f2=64 e=1548 it_max=2
inject desc resp=decerr
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2 expect=fetch_error
submit q=0 k=40 f1=3 f2=10 e=132 it_max=2
