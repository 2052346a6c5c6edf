# C01 (deliberate test bug): kudu_vsum_ctrl's reset value of the sample's IF phase,
# FirstPhase against FirstPhase + 1, proved from reset: kudu_mutant_vsum_por holds
# the reset in the first cycle. The phase register is loaded at every strobe and
# read only where a sum leaves the output stage, which needs a strobe's sample to
# have passed the detectors, a lane's four products and the output adds; so the
# first strobe has reloaded the register in both versions before any output reads
# it. The partitions that read it therefore take that valid chain with them
# (amend), so the proof sees the sequence, not free inputs.
[gold]
read_slang -DSYNTHESIS --top kudu_mutant_vsum_por @GOLD@/rtl/kudu_vsum_pkg.sv @GOLD@/rtl/kudu_mul.sv @GOLD@/rtl/kudu_cmul.sv @GOLD@/rtl/kudu_round_sat.sv @GOLD@/rtl/kudu_iq_detector.sv @GOLD@/rtl/kudu_vsum_ctrl.sv @GOLD@/rtl/kudu_vsum_lane.sv @GOLD@/rtl/kudu_vsum_out.sv @GOLD@/rtl/kudu_vsum.sv @GOLD@/tests/mutants/kudu_mutant_vsum_por.sv
prep -flatten -top kudu_mutant_vsum_por

[gate]
read_slang -DSYNTHESIS --top kudu_mutant_vsum_por @GATE@/rtl/kudu_vsum_pkg.sv @GATE@/rtl/kudu_mul.sv @GATE@/rtl/kudu_cmul.sv @GATE@/rtl/kudu_round_sat.sv @GATE@/rtl/kudu_iq_detector.sv @GATE@/rtl/kudu_vsum_ctrl.sv @GATE@/rtl/kudu_vsum_lane.sv @GATE@/rtl/kudu_vsum_out.sv @GATE@/rtl/kudu_vsum.sv @GOLD@/tests/mutants/kudu_mutant_vsum_por.sv
prep -flatten -top kudu_mutant_vsum_por

# The phase and what is formed from it (the output stage's up-conversion select)
# differ until the first strobe, where nothing reads them; the harness's reset must
# stay inside every partition so each one starts in reset.
[match *]
gold-nomatch *sample_phase*
gold-nomatch *u_out.phase_i*
gold-nomatch *u_out.if_d*
gold-nomatch *vs_rst_n*
gold-nomatch *u_vs.*rst_ni*
gold-nomatch *por_done_q*

[partition *]
amend *u_out.sum_valid_q
amend *u_out.total_valid_q
amend *u_out.valid_i
amend *lane_valid*
amend *u_lane.valid*
amend *u_lane.prod_valid
amend *u_lane.prod_last
amend *u_lane.last_pipe_q
amend *u_lane.issue*
amend *u_lane.load_i
amend *u_cmul.valid*
amend *det_valid*
amend *u_detector.valid*

[strategy sat]
use sat
depth 3

# An undecided partition is a failure; PDR finds the invariant that induction lacks.
[strategy pdr]
use sby
depth 10
engine abc pdr
