rtl/kudu_predistort_pkg.sv
rtl/kudu_round_sat.sv
rtl/kudu_mul.sv
rtl/kudu_cmul.sv
rtl/kudu_predistort_macro_stub.sv
rtl/kudu_ram_1p.sv
rtl/kudu_predistort_mag.sv
rtl/kudu_predistort_bank.sv
rtl/kudu_predistort_table.sv
rtl/kudu_predistort_interp.sv
rtl/kudu_predistort_apply.sv
rtl/kudu_predistort.sv
