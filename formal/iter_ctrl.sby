[tasks]
groups
release
report
groups16
release16
report16

[options]
mode prove
release: depth 8
report: depth 8
release16: depth 8
report16: depth 8

[engines]
groups: abc pdr
release: smtbmc yices
report: smtbmc yices
groups16: abc pdr
release16: smtbmc yices
report16: smtbmc yices

[script]
groups: read_slang -D FORMAL -D CHECK_GROUPS --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_plane.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
groups16: read_slang -D FORMAL -G NumSiso=16 -D CHECK_GROUPS --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_plane.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
release: read_slang -D FORMAL -D CHECK_RELEASE --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_plane.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
release16: read_slang -D FORMAL -G NumSiso=16 -D CHECK_RELEASE --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_plane.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
report: read_slang -D FORMAL -D CHECK_REPORT --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_plane.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
report16: read_slang -D FORMAL -G NumSiso=16 -D CHECK_REPORT --top mct_fv_iter_ctrl mct_pkg.sv mct_iter_pkg.sv mct_fifo.sv mct_iter_seq.sv mct_iter_block.sv mct_iter_crc.sv mct_iter_reader.sv mct_iter_hd_plane.sv mct_iter_hd_store.sv mct_iter_post.sv mct_iter_ctrl.sv mct_fv_iter_ctrl.sv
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
rtl/mct_iter_hd_plane.sv
rtl/mct_iter_hd_store.sv
rtl/mct_iter_post.sv
rtl/mct_iter_ctrl.sv
formal/mct_fv_iter_ctrl.sv
