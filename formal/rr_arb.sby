[tasks]
req3
req4

[options]
mode prove

[engines]
abc pdr

[script]
req3: read_slang -D FORMAL -G Requesters=3 --top mct_fv_rr_arb mct_dma_rr_arb.sv mct_fv_rr_arb.sv
req4: read_slang -D FORMAL -G Requesters=4 --top mct_fv_rr_arb mct_dma_rr_arb.sv mct_fv_rr_arb.sv
prep -top mct_fv_rr_arb

[files]
rtl/mct_dma_rr_arb.sv
formal/mct_fv_rr_arb.sv
