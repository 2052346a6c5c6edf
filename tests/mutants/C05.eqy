# C05 (deliberate test bug): kudu_interlock_trip's reset value of the ratio-floor
# flag of the previous sample, 1'b0 against 1'b1, proved from reset:
# kudu_mutant_interlock_por holds the reset in the first cycle. The flag is read only
# through the ratio checks, which need a sample without restart; the first sample
# after a reset always restarts (no predecessor), and every evaluated sample loads
# the flag in both versions. The partitions that read the flag therefore take the
# sample pipeline's valid and restart stages (and their names as the squares' load
# and the trip unit's inputs), the predecessor flag and the trip's set and latch
# terms with them (amend), so the proof sees that sequence, not free inputs.
[gold]
read_slang -DSYNTHESIS --top kudu_mutant_interlock_por @GOLD@/rtl/kudu_interlock_pkg.sv @GOLD@/rtl/kudu_mul.sv @GOLD@/rtl/kudu_interlock_square.sv @GOLD@/rtl/kudu_interlock_ratio.sv @GOLD@/rtl/kudu_interlock_trip.sv @GOLD@/rtl/kudu_interlock.sv @GOLD@/tests/mutants/kudu_mutant_interlock_por.sv
prep -flatten -top kudu_mutant_interlock_por

[gate]
read_slang -DSYNTHESIS --top kudu_mutant_interlock_por @GATE@/rtl/kudu_interlock_pkg.sv @GATE@/rtl/kudu_mul.sv @GATE@/rtl/kudu_interlock_square.sv @GATE@/rtl/kudu_interlock_ratio.sv @GATE@/rtl/kudu_interlock_trip.sv @GATE@/rtl/kudu_interlock.sv @GOLD@/tests/mutants/kudu_mutant_interlock_por.sv
prep -flatten -top kudu_mutant_interlock_por

# The flag and what is formed from it (the ratio hits, the fire and cause terms and
# the latched cause's hit) differ in cycles without an evaluated sample, where
# nothing reads them; the harness's reset must stay inside every partition so each
# one starts in reset.
[match *]
gold-nomatch *prev_above_floor_q*
gold-nomatch *ratio_ok*
gold-nomatch *u_trip.hit*
gold-nomatch *u_trip.fire*
gold-nomatch *u_trip.set_cause*
gold-nomatch *u_trip.latched_hit*
gold-nomatch *il_rst_n*
gold-nomatch *u_il.*rst_ni*
gold-nomatch *por_done_q*

[partition *]
amend *u_trip.eval_i*
amend *u_trip.restart_i*
amend *valid_q*
amend *u_square_*.load_i*
amend *restart_q*
amend *restart_c0*
amend *has_prev_q*
amend *u_trip.set
amend *u_trip.latch_trip

[strategy sat]
use sat
depth 3

# An undecided partition is a failure; PDR finds the invariant that induction lacks.
[strategy pdr]
use sby
depth 10
engine abc pdr
