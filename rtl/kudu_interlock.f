rtl/kudu_interlock_pkg.sv
rtl/kudu_mul.sv
rtl/kudu_interlock_square.sv
rtl/kudu_interlock_ratio.sv
rtl/kudu_interlock_trip.sv
rtl/kudu_interlock.sv
