[tasks]
words3
words4

[options]
mode prove

[engines]
abc pdr

[script]
words3: read_slang -D FORMAL -G Words=3 --top mct_fv_rd_buffer mct_ram_1r1w.sv mct_fifo.sv mct_dma_rd_buffer.sv mct_fv_rd_buffer.sv
words4: read_slang -D FORMAL -G Words=4 --top mct_fv_rd_buffer mct_ram_1r1w.sv mct_fifo.sv mct_dma_rd_buffer.sv mct_fv_rd_buffer.sv
prep -top mct_fv_rd_buffer

[files]
rtl/mct_ram_1r1w.sv
rtl/mct_fifo.sv
rtl/mct_dma_rd_buffer.sv
formal/mct_fv_rd_buffer.sv
