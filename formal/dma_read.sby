[tasks]
bytes4

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G AxiDataW=32 --top mct_fv_dma_read mct_pkg.sv mct_macro_models.sv mct_fifo.sv mct_ram_1r1w.sv mct_dma_rd_buffer.sv mct_dma_splitter.sv mct_dma_rr_arb.sv mct_dma_slice.sv mct_dma_read.sv mct_fv_dma_read.sv
prep -top mct_fv_dma_read

[files]
rtl/mct_pkg.sv
dv/gls/mct_macro_models.sv
rtl/mct_fifo.sv
rtl/mct_ram_1r1w.sv
rtl/mct_dma_rd_buffer.sv
rtl/mct_dma_splitter.sv
rtl/mct_dma_rr_arb.sv
rtl/mct_dma_slice.sv
rtl/mct_dma_read.sv
formal/mct_fv_dma_read.sv
