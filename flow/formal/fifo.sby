# kudu_fifo. control: count never above DEPTH, full and empty agree with the
# count and the pointers, pointers in range and apart by the count, at depths
# 16, 4 and 5 (k-induction). order: at depth 16 a tracked entry reaches the
# head in order with its data (PDR, which finds the storage invariant itself).
[tasks]
control
order

[options]
mode prove
control: depth 4

[engines]
control: smtbmc bitwuzla
order: abc pdr

[script]
control: read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_fifo kudu_storage.sv kudu_fifo.sv kudu_formal_reset.sv kudu_formal_fifo.sv
order: read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_fifo_order kudu_storage.sv kudu_fifo.sv kudu_formal_reset.sv kudu_formal_fifo_order.sv
control: prep -top kudu_formal_fifo
order: prep -top kudu_formal_fifo_order

[files]
../../rtl/kudu_storage.sv
../../rtl/kudu_fifo.sv
kudu_formal_reset.sv
kudu_formal_fifo.sv
kudu_formal_fifo_order.sv
