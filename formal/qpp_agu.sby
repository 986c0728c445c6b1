[tasks]
k120
k104

[options]
mode prove

[engines]
abc pdr

[script]
k120: read_slang -D FORMAL -G K=120 -G F1=103 -G F2=90 -G P=3 --top mct_fv_qpp_agu mct_pkg.sv mct_qpp_agu.sv mct_fv_qpp_agu.sv
k104: read_slang -D FORMAL -G K=104 -G F1=7 -G F2=26 -G P=2 --top mct_fv_qpp_agu mct_pkg.sv mct_qpp_agu.sv mct_fv_qpp_agu.sv
prep -top mct_fv_qpp_agu

[files]
rtl/mct_pkg.sv
rtl/mct_qpp_agu.sv
formal/mct_fv_qpp_agu.sv
