[tasks]
depth3
depth4

[options]
mode prove

[engines]
abc pdr

[script]
depth3: read_slang -D FORMAL -G Depth=3 --top mct_fv_fifo mct_fifo.sv mct_fv_fifo.sv
depth4: read_slang -D FORMAL -G Depth=4 --top mct_fv_fifo mct_fifo.sv mct_fv_fifo.sv
prep -top mct_fv_fifo

[files]
rtl/mct_fifo.sv
formal/mct_fv_fifo.sv
