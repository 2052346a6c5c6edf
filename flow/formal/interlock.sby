# kudu_interlock: a trip stays latched, with its cause and index, until a clear
# while its condition has gone, and falls only then; gone only while tripped;
# the active set changes only at a boundary or once after reset. Every input free.
[tasks]
latch

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_interlock kudu_interlock_pkg.sv kudu_mul.sv kudu_interlock_square.sv kudu_interlock_ratio.sv kudu_interlock_trip.sv kudu_interlock.sv kudu_formal_reset.sv kudu_formal_interlock.sv
prep -top kudu_formal_interlock

[files]
../../rtl/kudu_interlock_pkg.sv
../../rtl/kudu_mul.sv
../../rtl/kudu_interlock_square.sv
../../rtl/kudu_interlock_ratio.sv
../../rtl/kudu_interlock_trip.sv
../../rtl/kudu_interlock.sv
kudu_formal_reset.sv
kudu_formal_interlock.sv
