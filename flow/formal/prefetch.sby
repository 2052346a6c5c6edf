# kudu_prefetch: per stream at most 16 slots reserved (credit) and landed beats
# within them, so the FIFO cannot overflow; no request while aborted; with the
# staging register, never more than 17 entries asked for and not popped, and
# every returning beat finds a free slot (kudu_props_prefetch.sv).
# BURST_LEN 8 (default) and 16 (the largest legal).
[tasks]
bl8
bl16

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
bl8: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=8 --top kudu_formal_prefetch kudu_pkg.sv kudu_storage.sv kudu_prefetch.sv kudu_formal_reset.sv kudu_props_prefetch.sv kudu_formal_prefetch.sv
bl16: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=16 --top kudu_formal_prefetch kudu_pkg.sv kudu_storage.sv kudu_prefetch.sv kudu_formal_reset.sv kudu_props_prefetch.sv kudu_formal_prefetch.sv
prep -top kudu_formal_prefetch

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_storage.sv
../../rtl/kudu_prefetch.sv
kudu_formal_reset.sv
kudu_props_prefetch.sv
kudu_formal_prefetch.sv
