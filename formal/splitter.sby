[tasks]
bytes32
bytes16

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
bytes32: read_slang -D FORMAL -G ByteShift=5 --top mct_fv_splitter mct_pkg.sv mct_dma_splitter.sv mct_fv_splitter.sv
bytes16: read_slang -D FORMAL -G ByteShift=4 --top mct_fv_splitter mct_pkg.sv mct_dma_splitter.sv mct_fv_splitter.sv
prep -top mct_fv_splitter

[files]
rtl/mct_pkg.sv
rtl/mct_dma_splitter.sv
formal/mct_fv_splitter.sv
