# Mutant M95 against the product: the report job of a skipped or aborted block
# posted with need_crc set. Iteration control is proved by k-induction in each
# build, with the hard-decision store cut out and the two sides sharing every
# register but the post unit's job queue and the need_crc bit of its current job.

[tasks]
small
large

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -G NumSiso=4 -G AxiDataW=128 --top mct_fv_m95 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_fifo.sv gold_mct_iter_seq.sv gold_mct_iter_block.sv gold_mct_iter_reader.sv gold_mct_iter_crc.sv gold_mct_iter_post.sv gold_mct_iter_ctrl.sv gold_mct_fv_m95_hd_store.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_fifo.sv gate_mct_iter_seq.sv gate_mct_iter_block.sv gate_mct_iter_reader.sv gate_mct_iter_crc.sv gate_mct_iter_post.sv gate_mct_iter_ctrl.sv gate_mct_fv_m95_hd_store.sv mct_fv_m95.sv
large: read_slang -D FORMAL -G NumSiso=16 -G AxiDataW=256 --top mct_fv_m95 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_fifo.sv gold_mct_iter_seq.sv gold_mct_iter_block.sv gold_mct_iter_reader.sv gold_mct_iter_crc.sv gold_mct_iter_post.sv gold_mct_iter_ctrl.sv gold_mct_fv_m95_hd_store.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_fifo.sv gate_mct_iter_seq.sv gate_mct_iter_block.sv gate_mct_iter_reader.sv gate_mct_iter_crc.sv gate_mct_iter_post.sv gate_mct_iter_ctrl.sv gate_mct_fv_m95_hd_store.sv mct_fv_m95.sv
prep -top mct_fv_m95
flatten
memory_map
async2sync
dffunmap
opt_clean
write_rtlil split.il
exec -- python3 share_state.py split.il shared.il u_post.job_q.need_crc u_job_fifo.entries_q
design -reset
read_rtlil shared.il
prep -top mct_fv_m95

[files]
gold_mct_pkg.sv gold/rtl/mct_pkg.sv
gold_mct_iter_pkg.sv gold/rtl/mct_iter_pkg.sv
gold_mct_fifo.sv gold/rtl/mct_fifo.sv
gold_mct_iter_seq.sv gold/rtl/mct_iter_seq.sv
gold_mct_iter_block.sv gold/rtl/mct_iter_block.sv
gold_mct_iter_reader.sv gold/rtl/mct_iter_reader.sv
gold_mct_iter_crc.sv gold/rtl/mct_iter_crc.sv
gold_mct_iter_post.sv gold/rtl/mct_iter_post.sv
gold_mct_iter_ctrl.sv gold/rtl/mct_iter_ctrl.sv
gold_mct_fv_m95_hd_store.sv gold/formal/equiv/mct_fv_m95_hd_store.sv
gate_mct_pkg.sv gate/rtl/mct_pkg.sv
gate_mct_iter_pkg.sv gate/rtl/mct_iter_pkg.sv
gate_mct_fifo.sv gate/rtl/mct_fifo.sv
gate_mct_iter_seq.sv gate/rtl/mct_iter_seq.sv
gate_mct_iter_block.sv gate/rtl/mct_iter_block.sv
gate_mct_iter_reader.sv gate/rtl/mct_iter_reader.sv
gate_mct_iter_crc.sv gate/rtl/mct_iter_crc.sv
gate_mct_iter_post.sv gate/rtl/mct_iter_post.sv
gate_mct_iter_ctrl.sv gate/rtl/mct_iter_ctrl.sv
gate_mct_fv_m95_hd_store.sv gate/formal/equiv/mct_fv_m95_hd_store.sv
mct_fv_m95.sv gold/formal/equiv/mct_fv_m95.sv
share_state.py gold/formal/equiv/share_state.py
