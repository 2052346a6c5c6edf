# P03 (deliberate test bug): kudu_pole's reset value of the add stage's result
# destination, DestBase against DestCand, proved from reset: kudu_mutant_pole_por
# holds the reset in the first cycle. A destination is read only where a circular
# run ends (its rounding cycle picks the base or the look-ahead result); every
# circular run sets it at its start, in both versions, and the hyperbolic run that
# carries the reset value never ends there. The partitions that load the results
# therefore take the ring's valid and mode flags and the shift stage's step
# decodes with them (amend), so the proof sees that sequence, not free inputs.
[gold]
read_slang -DSYNTHESIS --top kudu_mutant_pole_por @GOLD@/rtl/kudu_pkg.sv @GOLD@/rtl/kudu_round_sat.sv @GOLD@/rtl/kudu_pole.sv @GOLD@/tests/mutants/kudu_mutant_pole_por.sv
prep -flatten -top kudu_mutant_pole_por

[gate]
read_slang -DSYNTHESIS --top kudu_mutant_pole_por @GATE@/rtl/kudu_pkg.sv @GATE@/rtl/kudu_round_sat.sv @GATE@/rtl/kudu_pole.sv @GOLD@/tests/mutants/kudu_mutant_pole_por.sv
prep -flatten -top kudu_mutant_pole_por

# The destinations of both ring stages differ while the first hyperbolic run
# circulates, where nothing reads them; the harness's reset must stay inside every
# partition so each one starts in reset.
[match *]
gold-nomatch *dest_q*
gold-nomatch *pole_rst_n*
gold-nomatch *u_pole.rst_ni*
gold-nomatch *por_done_q*

[partition *]
amend *u_pole.sh_at_done
amend *u_pole.sh_at_step
amend *u_pole.sh_at_radius
amend *u_pole.sh_valid_q
amend *u_pole.sh_mode_q
amend *u_pole.ad_valid_q
amend *u_pole.ad_mode_q

[strategy sat]
use sat
depth 3

# An undecided partition is a failure; PDR finds the invariant that induction lacks.
[strategy pdr]
use sby
depth 10
engine abc pdr
