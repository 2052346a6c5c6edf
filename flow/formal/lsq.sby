# kudu_lsq: the result record changes only in a cycle with done_o, and the
# active set only in the cycle after boundary_i, taking the shadow set whole.
# Every input free, at POLY_ORDER = 2 (the default) and 3 (the largest).
[tasks]
default
l3

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
default: read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_lsq kudu_lsq_pkg.sv kudu_mul.sv kudu_lsq_ctrl.sv kudu_lsq_mac.sv kudu_lsq_acc.sv kudu_lsq.sv kudu_formal_reset.sv kudu_formal_lsq.sv
l3: read_slang -DFORMAL -DSYNTHESIS -G POLY_ORDER=3 --top kudu_formal_lsq kudu_lsq_pkg.sv kudu_mul.sv kudu_lsq_ctrl.sv kudu_lsq_mac.sv kudu_lsq_acc.sv kudu_lsq.sv kudu_formal_reset.sv kudu_formal_lsq.sv
prep -top kudu_formal_lsq

[files]
../../rtl/kudu_lsq_pkg.sv
../../rtl/kudu_mul.sv
../../rtl/kudu_lsq_ctrl.sv
../../rtl/kudu_lsq_mac.sv
../../rtl/kudu_lsq_acc.sv
../../rtl/kudu_lsq.sv
kudu_formal_reset.sv
kudu_formal_lsq.sv
