[tasks]
queues3
queues4

[options]
mode prove

[engines]
abc pdr

[script]
queues3: read_slang -D FORMAL -G NumQueues=3 --top mct_fv_regs_wrr mct_pkg.sv mct_regs_wrr.sv mct_fv_regs_wrr.sv
queues4: read_slang -D FORMAL -G NumQueues=4 --top mct_fv_regs_wrr mct_pkg.sv mct_regs_wrr.sv mct_fv_regs_wrr.sv
prep -top mct_fv_regs_wrr

[files]
rtl/mct_pkg.sv
rtl/mct_regs_wrr.sv
formal/mct_fv_regs_wrr.sv
