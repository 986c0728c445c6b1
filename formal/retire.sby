[tasks]
queues2
queues3

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
queues2: read_slang -D FORMAL -G NumQueues=2 --top mct_fv_retire mct_pkg.sv mct_desc_ctx_pkg.sv mct_fifo.sv mct_desc_ctx_retire.sv mct_fv_retire.sv
queues3: read_slang -D FORMAL -G NumQueues=3 --top mct_fv_retire mct_pkg.sv mct_desc_ctx_pkg.sv mct_fifo.sv mct_desc_ctx_retire.sv mct_fv_retire.sv
prep -top mct_fv_retire

[files]
rtl/mct_pkg.sv
rtl/mct_desc_ctx_pkg.sv
rtl/mct_fifo.sv
rtl/mct_desc_ctx_retire.sv
formal/mct_fv_retire.sv
