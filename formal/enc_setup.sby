[tasks]
walk

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top mct_fv_enc_setup mct_pkg.sv mct_enc_low_pkg.sv mct_enc_pkg.sv mct_fv_walk_pkg.sv mct_enc_setup.sv mct_fv_enc_setup.sv
prep -top mct_fv_enc_setup

[files]
rtl/mct_pkg.sv
rtl/mct_enc_low_pkg.sv
rtl/mct_enc_pkg.sv
formal/mct_fv_walk_pkg.sv
rtl/mct_enc_setup.sv
formal/mct_fv_enc_setup.sv
