# kudu_axi_master: at most four read and four write bursts outstanding, AR, AW
# and W held with a stable payload while stalled, rd_idle_o and wr_idle_o
# exactly when no burst is open. Default widths, BURST_LEN = 8.
[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_axi_master kudu_pkg.sv kudu_storage.sv kudu_fifo.sv kudu_axi_master.sv kudu_formal_reset.sv kudu_formal_axi_master.sv
prep -top kudu_formal_axi_master

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_storage.sv
../../rtl/kudu_fifo.sv
../../rtl/kudu_axi_master.sv
kudu_formal_reset.sv
kudu_formal_axi_master.sv
