rtl/kudu_vsum_pkg.sv
rtl/kudu_mul.sv
rtl/kudu_cmul.sv
rtl/kudu_round_sat.sv
rtl/kudu_iq_detector.sv
rtl/kudu_vsum_ctrl.sv
rtl/kudu_vsum_lane.sv
rtl/kudu_vsum_out.sv
rtl/kudu_vsum.sv
