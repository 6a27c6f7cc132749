# ============================================================================
# bya_store_fifo.sby : store FIFO proofs at four entries
# ============================================================================

[tasks]
order prove order_files
fwd prove fwd_files
reach cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
order_files: read_slang -G CHECK_FWD=0 --top bya_store_fifo_fv bya_pkg.sv bya_store_fifo_entries.sv bya_store_fifo_fwd.sv bya_store_fifo_read.sv bya_store_fifo_drain.sv bya_store_fifo.sv bya_store_fifo_prop_chk.sv bya_store_fifo_fv.sv
fwd_files: read_slang -G CHECK_ORDER=0 --top bya_store_fifo_fv bya_pkg.sv bya_store_fifo_entries.sv bya_store_fifo_fwd.sv bya_store_fifo_read.sv bya_store_fifo_drain.sv bya_store_fifo.sv bya_store_fifo_prop_chk.sv bya_store_fifo_fv.sv
reach: read_slang --top bya_store_fifo_fv bya_pkg.sv bya_store_fifo_entries.sv bya_store_fifo_fwd.sv bya_store_fifo_read.sv bya_store_fifo_drain.sv bya_store_fifo.sv bya_store_fifo_prop_chk.sv bya_store_fifo_fv.sv
prep -top bya_store_fifo_fv
setundef -undriven -anyseq

[files]
../../rtl/bya_pkg.sv
../../rtl/bya_store_fifo_entries.sv
../../rtl/bya_store_fifo_fwd.sv
../../rtl/bya_store_fifo_read.sv
../../rtl/bya_store_fifo_drain.sv
../../rtl/bya_store_fifo.sv
../../rtl/chk/bya_store_fifo_prop_chk.sv
bya_store_fifo_fv.sv
