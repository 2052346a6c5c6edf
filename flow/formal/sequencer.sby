# kudu_sequencer: drive forced off from reset and while aborted until re-armed,
# role only in fill/flattop/decay (or the held last role), pops only at a
# fill/flattop tick, irq rises only in done, stat_req only in status, legal
# phase; the active set loads only at the pre-tick of wait-start, the ADC delay
# moves only with it, role last and next_slope agree with the phases
# (kudu_props_sequencer.sv). Every input free. Default parameters, and
# AXI_AW = 24 as unit_seq runs.
[tasks]
default
aw24

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
default: read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_sequencer kudu_pkg.sv kudu_sequencer.sv kudu_formal_reset.sv kudu_props_sequencer.sv kudu_formal_sequencer.sv
aw24: read_slang -DFORMAL -DSYNTHESIS -G AXI_AW=24 --top kudu_formal_sequencer kudu_pkg.sv kudu_sequencer.sv kudu_formal_reset.sv kudu_props_sequencer.sv kudu_formal_sequencer.sv
prep -top kudu_formal_sequencer

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_sequencer.sv
kudu_formal_reset.sv
kudu_props_sequencer.sv
kudu_formal_sequencer.sv
