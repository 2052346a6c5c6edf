# kudu_capture: FIFO count never above 16 with pointers apart by the count; no
# write burst is requested, nor a W beat loaded, for data not in the FIFO.
# BURST_LEN 8 (default) and 4 (tested as well).
[tasks]
bl8
bl4

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
bl8: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=8 --top kudu_formal_capture kudu_pkg.sv kudu_storage.sv kudu_capture.sv kudu_formal_reset.sv kudu_formal_capture.sv
bl4: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=4 --top kudu_formal_capture kudu_pkg.sv kudu_storage.sv kudu_capture.sv kudu_formal_reset.sv kudu_formal_capture.sv
prep -top kudu_formal_capture

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_storage.sv
../../rtl/kudu_capture.sv
kudu_formal_reset.sv
kudu_formal_capture.sv
