rtl/kudu_lsq_pkg.sv
rtl/kudu_mul.sv
rtl/kudu_lsq_ctrl.sv
rtl/kudu_lsq_mac.sv
rtl/kudu_lsq_acc.sv
rtl/kudu_lsq.sv
