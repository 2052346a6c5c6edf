# M14 (deliberate test bug): kudu_sequencer's reset value of the sticky status flags,
# '0 against '1, proved from reset: kudu_mutant_seq_por holds the reset in the first
# cycle. The flags reach an output only through the status record, loaded when drain
# ends; drain is reached only through an accepted trigger, which clears the flags in
# both versions. The partitions that load the record therefore take the phase register
# and the drain exit with them (amend), so the proof sees that sequence, not free inputs.
[gold]
read_slang -DSYNTHESIS --top kudu_mutant_seq_por @GOLD@/rtl/kudu_pkg.sv @GOLD@/rtl/kudu_sequencer.sv @GOLD@/tests/mutants/kudu_mutant_seq_por.sv
prep -flatten -top kudu_mutant_seq_por

[gate]
read_slang -DSYNTHESIS --top kudu_mutant_seq_por @GATE@/rtl/kudu_pkg.sv @GATE@/rtl/kudu_sequencer.sv @GOLD@/tests/mutants/kudu_mutant_seq_por.sv
prep -flatten -top kudu_mutant_seq_por

# The flags and what is formed from them differ until the first trigger; the
# harness's reset must stay inside every partition so each one starts in reset.
[match *]
gold-nomatch *flags_q*
gold-nomatch *flags_d*
gold-nomatch *rec_d*
gold-nomatch *seq_rst_n*
gold-nomatch *u_seq.rst_ni*
gold-nomatch *por_done_q*

[partition *]
amend u_seq.drain_exit
amend *phase_o
amend u_seq.phase_q

[strategy sat]
use sat
depth 3

# An undecided partition is a failure; PDR finds the invariant that induction lacks.
[strategy pdr]
use sby
depth 10
engine abc pdr
