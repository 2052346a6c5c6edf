# M26 (deliberate test bug): kudu_emulator's state sign extension by generate branch,
# original against mutated, at STATE_W = 24 where the mutation swaps the branch taken.
# Equivalent at every STATE_W: g_state_full assigns the signed state to the signed
# 32-bit operand, which sign-extends exactly as g_state_extend's replication does; at
# the tested STATE_W = 32 both versions elaborate g_state_full, so no test can tell.
[gold]
read_slang -DSYNTHESIS -G STATE_W=24 --top kudu_emulator @GOLD@/rtl/kudu_pkg.sv @GOLD@/rtl/kudu_mul.sv @GOLD@/rtl/kudu_round_sat.sv @GOLD@/rtl/kudu_emulator.sv
prep -top kudu_emulator

[gate]
read_slang -DSYNTHESIS -G STATE_W=24 --top kudu_emulator @GATE@/rtl/kudu_pkg.sv @GATE@/rtl/kudu_mul.sv @GATE@/rtl/kudu_round_sat.sv @GATE@/rtl/kudu_emulator.sv
prep -top kudu_emulator

[strategy sat]
use sat
depth 5
