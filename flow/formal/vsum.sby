# kudu_vsum: the active coefficient set changes only at the boundary strobe,
# takes the shadow set whole, and is zero until the first boundary. Every input
# free, at DATA_W = 18 (the width kudu_llrf takes) and 16 (the legal minimum).
[tasks]
default
w16

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
default: read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_vsum kudu_vsum_pkg.sv kudu_mul.sv kudu_cmul.sv kudu_round_sat.sv kudu_iq_detector.sv kudu_vsum_ctrl.sv kudu_vsum_lane.sv kudu_vsum_out.sv kudu_vsum.sv kudu_formal_reset.sv kudu_formal_vsum.sv
w16: read_slang -DFORMAL -DSYNTHESIS -G DATA_W=16 --top kudu_formal_vsum kudu_vsum_pkg.sv kudu_mul.sv kudu_cmul.sv kudu_round_sat.sv kudu_iq_detector.sv kudu_vsum_ctrl.sv kudu_vsum_lane.sv kudu_vsum_out.sv kudu_vsum.sv kudu_formal_reset.sv kudu_formal_vsum.sv
prep -top kudu_formal_vsum

[files]
../../rtl/kudu_vsum_pkg.sv
../../rtl/kudu_mul.sv
../../rtl/kudu_cmul.sv
../../rtl/kudu_round_sat.sv
../../rtl/kudu_iq_detector.sv
../../rtl/kudu_vsum_ctrl.sv
../../rtl/kudu_vsum_lane.sv
../../rtl/kudu_vsum_out.sv
../../rtl/kudu_vsum.sv
kudu_formal_reset.sv
kudu_formal_vsum.sv
