# kudu_predistort: the active bank changes only in the cycle after a boundary
# strobe, and then exactly when a swap was pending or committed with it; a
# pending swap waits for that boundary; table_valid only rises, at a swap.
# Every input free; DEPTH = 256 with the RAM macros as black boxes (k-induction).
[tasks]
bank

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DSYNTHESIS --top kudu_formal_predistort kudu_predistort_pkg.sv kudu_round_sat.sv kudu_mul.sv kudu_cmul.sv kudu_predistort_macro_stub.sv kudu_ram_1p.sv kudu_predistort_mag.sv kudu_predistort_bank.sv kudu_predistort_table.sv kudu_predistort_interp.sv kudu_predistort_apply.sv kudu_predistort.sv kudu_formal_reset.sv kudu_formal_predistort.sv
prep -top kudu_formal_predistort

[files]
../../rtl/kudu_predistort_pkg.sv
../../rtl/kudu_round_sat.sv
../../rtl/kudu_mul.sv
../../rtl/kudu_cmul.sv
../../rtl/kudu_predistort_macro_stub.sv
../../rtl/kudu_ram_1p.sv
../../rtl/kudu_predistort_mag.sv
../../rtl/kudu_predistort_bank.sv
../../rtl/kudu_predistort_table.sv
../../rtl/kudu_predistort_interp.sv
../../rtl/kudu_predistort_apply.sv
../../rtl/kudu_predistort.sv
kudu_formal_reset.sv
kudu_formal_predistort.sv
