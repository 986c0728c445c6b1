[tasks]
lanes4
lanes8
lanes16

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
lanes4: read_slang -D FORMAL -G N=4 -G Segments=2 --top mct_fv_lane_net mct_lane_net.sv mct_fv_lane_net.sv
lanes8: read_slang -D FORMAL -G N=8 -G Segments=4 --top mct_fv_lane_net mct_lane_net.sv mct_fv_lane_net.sv
lanes16: read_slang -D FORMAL -G N=16 -G Segments=4 --top mct_fv_lane_net mct_lane_net.sv mct_fv_lane_net.sv
prep -top mct_fv_lane_net

[files]
rtl/mct_lane_net.sv
formal/mct_fv_lane_net.sv
