rtl/kudu_detune_est_pkg.sv
rtl/kudu_mul.sv
rtl/kudu_round_sat.sv
rtl/kudu_detune_est_cordic.sv
rtl/kudu_detune_est_front.sv
rtl/kudu_detune_est_acc.sv
rtl/kudu_detune_est_sums.sv
rtl/kudu_detune_est_div.sv
rtl/kudu_detune_est_solve.sv
rtl/kudu_detune_est.sv
