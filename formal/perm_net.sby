[tasks]
banks4
banks8

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
banks4: read_slang -D FORMAL -G Banks=4 --top mct_fv_perm_net mct_perm_net.sv mct_fv_perm_net.sv
banks8: read_slang -D FORMAL -G Banks=8 --top mct_fv_perm_net mct_perm_net.sv mct_fv_perm_net.sv
prep -top mct_fv_perm_net

[files]
rtl/mct_perm_net.sv
formal/mct_fv_perm_net.sv
