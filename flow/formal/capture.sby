# kudu_capture: the capture store of kudu_pkg::CapDepth = 17 entries (one more
# than the prefetch FIFO): count never above 17, both pointers below 17 and
# apart by the count modulo 17 (they wrap by hand); no write burst is
# requested, nor a W beat loaded, for data not in the store.
# BURST_LEN 8 (default) and 4 (tested as well), every input free. The status
# tasks (BURST_LEN 8, and 2 where the record is longer than BURST_LEN) add the
# sequencer's status request and prove the status write one 4-beat burst at the
# latched address with the record's words in order (kudu_props_capture.sv).
[tasks]
bl8
bl4
status8
status2

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
bl8: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=8 --top kudu_formal_capture kudu_pkg.sv kudu_storage.sv kudu_capture.sv kudu_formal_reset.sv kudu_props_capture.sv kudu_formal_capture.sv
bl4: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=4 --top kudu_formal_capture kudu_pkg.sv kudu_storage.sv kudu_capture.sv kudu_formal_reset.sv kudu_props_capture.sv kudu_formal_capture.sv
status8: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=8 -G STATUS_WRITE=1 --top kudu_formal_capture kudu_pkg.sv kudu_storage.sv kudu_capture.sv kudu_formal_reset.sv kudu_props_capture.sv kudu_formal_capture.sv
status2: read_slang -DFORMAL -DSYNTHESIS -G BURST_LEN=2 -G STATUS_WRITE=1 --top kudu_formal_capture kudu_pkg.sv kudu_storage.sv kudu_capture.sv kudu_formal_reset.sv kudu_props_capture.sv kudu_formal_capture.sv
prep -top kudu_formal_capture

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_storage.sv
../../rtl/kudu_capture.sv
kudu_formal_reset.sv
kudu_props_capture.sv
kudu_formal_capture.sv
