[tasks]
groups
release
report

[options]
mode prove
release: depth 8
report: depth 8

[engines]
groups: abc pdr
release: smtbmc yices
report: smtbmc yices

[script]
groups: read_slang -D FORMAL -D CHECK_GROUPS --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
release: read_slang -D FORMAL -D CHECK_RELEASE --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
report: read_slang -D FORMAL -D CHECK_REPORT --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
prep -top mct_fv_iter_ctrl
cutpoint w:*.u_block.seq_busy w:*.u_block.seq_done
cutpoint w:u_ctrl.u_post.reader_valid w:u_ctrl.u_post.reader_last w:u_ctrl.u_post.reader_changed w:u_ctrl.u_post.reader_busy
cutpoint w:u_ctrl.u_post.crc_ready w:u_ctrl.u_post.crc_zero

[files]
rtl/mct_pkg.sv
rtl/mct_iter_pkg.sv
rtl/mct_fifo.sv
rtl/mct_iter_seq.sv
rtl/mct_iter_block.sv
rtl/mct_iter_crc.sv
rtl/mct_iter_reader.sv
rtl/mct_iter_hd_store.sv
rtl/mct_iter_post.sv
rtl/mct_iter_ctrl.sv
formal/mct_fv_iter_ctrl.sv
