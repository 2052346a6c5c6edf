# kudu_detune_est: the active set changes only at the boundary strobe (or the
# load in the first cycle after reset) and takes the shadow set whole; the
# result record changes only with done_o and is zero until the first one.
# Every input free. Two tasks: the swap alone (small cone), and the record,
# whose cone holds the solver.
[tasks]
swap
record

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
swap: read_slang -DFORMAL -DSYNTHESIS -G CHECK_RECORD=0 --top kudu_formal_detune_est kudu_detune_est_pkg.sv kudu_mul.sv kudu_round_sat.sv kudu_detune_est_cordic.sv kudu_detune_est_front.sv kudu_detune_est_acc.sv kudu_detune_est_sums.sv kudu_detune_est_div.sv kudu_detune_est_solve.sv kudu_detune_est.sv kudu_formal_reset.sv kudu_formal_detune_est.sv
record: read_slang -DFORMAL -DSYNTHESIS -G CHECK_SWAP=0 --top kudu_formal_detune_est kudu_detune_est_pkg.sv kudu_mul.sv kudu_round_sat.sv kudu_detune_est_cordic.sv kudu_detune_est_front.sv kudu_detune_est_acc.sv kudu_detune_est_sums.sv kudu_detune_est_div.sv kudu_detune_est_solve.sv kudu_detune_est.sv kudu_formal_reset.sv kudu_formal_detune_est.sv
prep -top kudu_formal_detune_est

[files]
../../rtl/kudu_detune_est_pkg.sv
../../rtl/kudu_mul.sv
../../rtl/kudu_round_sat.sv
../../rtl/kudu_detune_est_cordic.sv
../../rtl/kudu_detune_est_front.sv
../../rtl/kudu_detune_est_acc.sv
../../rtl/kudu_detune_est_sums.sv
../../rtl/kudu_detune_est_div.sv
../../rtl/kudu_detune_est_solve.sv
../../rtl/kudu_detune_est.sv
kudu_formal_reset.sv
kudu_formal_detune_est.sv
