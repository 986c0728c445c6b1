[tasks]
queues2
queues1

[options]
mode prove

[engines]
abc pdr

[script]
queues2: read_slang -D FORMAL -G NumQueues=2 -G SizeLog2=1 -G CqSlots=2 --top mct_fv_regs_flush mct_pkg.sv mct_regs_flush.sv mct_fv_regs_flush.sv
queues1: read_slang -D FORMAL -G NumQueues=1 -G SizeLog2=2 -G CqSlots=3 --top mct_fv_regs_flush mct_pkg.sv mct_regs_flush.sv mct_fv_regs_flush.sv
prep -top mct_fv_regs_flush

[files]
rtl/mct_pkg.sv
rtl/mct_regs_flush.sv
formal/mct_fv_regs_flush.sv
