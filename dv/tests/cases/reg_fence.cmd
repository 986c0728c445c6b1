# Every engine at once is refused
fence siso=all err
read FENCE_MASK value=0

# One engine, acknowledged while idle
fence siso=0-0 wait_ack=1
read FENCE_MASK value=1
read FENCE_ACK value=1
unfence siso=0-0
read FENCE_MASK value=0

# All but engine 0, then engine 0 is refused
fence siso=from:1 wait_ack=1
fence siso=0-0 err
read FENCE_MASK value=0 mask=0x1
submit q=0 k=1024 f1=31 f2=64 e=3084 it_max=2
wait idle
unfence siso=all
read FENCE_MASK value=0
