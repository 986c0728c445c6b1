# Every algorithm, stop rule and HARQ mode, with each rv below Ncb and repeating past it
submit q=0 k=40 f1=3 f2=10 e=132 rv=0 algo=maxlog scale=0.75 stop=none crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=1 algo=maxlog scale=0.75 stop=none crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=2 algo=maxlog scale=0.75 stop=none crc=poly1 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=3 algo=maxlog scale=0.75 stop=crc crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=0 algo=maxlog scale=0.75 stop=crc crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=1 algo=maxlog scale=0.75 stop=crc crc=poly1 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=2 algo=maxlog scale=0.75 stop=stability crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=3 algo=maxlog scale=0.75 stop=stability crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=0 algo=maxlog scale=0.75 stop=stability crc=poly1 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=1 algo=maxlog scale=0.75 stop=either crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=2 algo=maxlog scale=0.75 stop=either crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=3 algo=maxlog scale=0.75 stop=either crc=poly1 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=0 algo=logmap stop=none crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=1 algo=logmap stop=none crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=2 algo=logmap stop=none crc=poly1 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=3 algo=logmap stop=crc crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=0 algo=logmap stop=crc crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=1 algo=logmap stop=crc crc=poly1 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=2 algo=logmap stop=stability crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=132 rv=3 algo=logmap stop=stability crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=0 algo=logmap stop=stability crc=poly1 harq=combine it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=1 algo=logmap stop=either crc=poly1 harq=none it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=2 algo=logmap stop=either crc=poly1 harq=store it_max=2
submit q=0 k=40 f1=3 f2=10 e=400 rv=3 algo=logmap stop=either crc=poly1 harq=combine it_max=2
