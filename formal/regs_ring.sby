[tasks]
queues2
queues1
race
head

[options]
mode prove

[engines]
abc pdr

[script]
queues2: read_slang -D FORMAL -G NumQueues=2 -G MaxSizeLog2=2 --top mct_fv_regs_ring mct_pkg.sv mct_regs_ring.sv mct_fv_regs_ring.sv
queues1: read_slang -D FORMAL -G NumQueues=1 -G MaxSizeLog2=3 --top mct_fv_regs_ring mct_pkg.sv mct_regs_ring.sv mct_fv_regs_ring.sv
race: read_slang -D FORMAL -G NumQueues=1 -G MaxSizeLog2=2 -G SameCycleDoorbell=1 --top mct_fv_regs_ring mct_pkg.sv mct_regs_ring.sv mct_fv_regs_ring.sv
head: read_slang -D FORMAL -G NumQueues=1 -G MaxSizeLog2=2 -G MoveBack=1 --top mct_fv_regs_ring mct_pkg.sv mct_regs_ring.sv mct_fv_regs_ring.sv
prep -top mct_fv_regs_ring

[files]
rtl/mct_pkg.sv
rtl/mct_regs_ring.sv
formal/mct_fv_regs_ring.sv
