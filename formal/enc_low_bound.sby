[tasks]
bound

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -G AxiDataW=128 --top mct_fv_enc_low_bound mct_pkg.sv mct_enc_low_pkg.sv mct_enc_pkg.sv mct_fv_walk_pkg.sv mct_enc_select.sv mct_fv_enc_low_bound.sv
prep -top mct_fv_enc_low_bound

[files]
rtl/mct_pkg.sv
rtl/mct_enc_low_pkg.sv
rtl/mct_enc_pkg.sv
formal/mct_fv_walk_pkg.sv
rtl/mct_enc_select.sv
formal/mct_fv_enc_low_bound.sv
