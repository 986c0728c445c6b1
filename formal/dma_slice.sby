[tasks]
slice

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top mct_fv_dma_slice mct_dma_slice.sv mct_fv_dma_slice.sv
prep -top mct_fv_dma_slice

[files]
rtl/mct_dma_slice.sv
formal/mct_fv_dma_slice.sv
