# kudu_sequencer's bounded liveness (kudu_props_live.sv, harness kudu_formal_live.sv): with the
# sample clock regular, the DAC update within DAC_MAX of its tick and the fetch, drain and status
# partners within bounds that are free constants, every non-idle phase ends, and a pulse reaches
# done within start_delay * SAMPLE_DIV + (n_all - 1) * SAMPLE_DIV + DAC_MAX + drain + status + 7
# cycles of its trigger (k-induction on the helper invariants of the harness).
#   div128: every property at SAMPLE_DIV 128, DAC_MAX 32 (18 + the largest ADC delay).
#   div500: at the default SAMPLE_DIV, every property but the pulse bound in cycles.
#   witness: at SAMPLE_DIV 6, DAC_MAX 4, a pulse of two samples reaching done at exactly its
#            bound (make formal counts it only when the search finds it).
[tasks]
div128 prove
div500 prove
witness

[options]
prove: mode prove
prove: depth 2
witness: mode bmc
witness: expect fail
witness: depth 36

[engines]
prove: smtbmc bitwuzla
witness: abc bmc3

[script]
div128: read_slang -DFORMAL -DSYNTHESIS -G SAMPLE_DIV=128 --top kudu_formal_live kudu_pkg.sv kudu_sequencer.sv kudu_formal_reset.sv kudu_props_live.sv kudu_formal_live.sv
div500: read_slang -DFORMAL -DSYNTHESIS -G SAMPLE_DIV=500 --top kudu_formal_live kudu_pkg.sv kudu_sequencer.sv kudu_formal_reset.sv kudu_props_live.sv kudu_formal_live.sv
witness: read_slang -DFORMAL -DSYNTHESIS -G SAMPLE_DIV=6 -G DAC_MAX=4 -G WITNESS=1 --top kudu_formal_live kudu_pkg.sv kudu_sequencer.sv kudu_formal_reset.sv kudu_props_live.sv kudu_formal_live.sv
prep -top kudu_formal_live
# The sequencer's own properties are proved by sequencer.sby; its phase and sample-count
# invariants stay as helpers here.
prove: chformal -assert -remove kudu_formal_live/u_dut.f_zero_* kudu_formal_live/u_dut.f_interlock_* kudu_formal_live/u_dut.f_role_* kudu_formal_live/u_dut.f_drive_* kudu_formal_live/u_dut.f_capture_* kudu_formal_live/u_dut.f_pop_fill_* kudu_formal_live/u_dut.f_irq_* kudu_formal_live/u_dut.f_stat_* kudu_formal_live/u_dut.f_abort_flag_zero
# At SAMPLE_DIV 500 the cycle bound's arithmetic leaves the solver undecided within the time
# limit: that task proves the phase properties, in ticks and cycles, without the pulse bound.
div500: chformal -assert -remove kudu_formal_live/u_live.p_pulse_bound kudu_formal_live/g_helpers.h_age_* kudu_formal_live/g_helpers.h_drain_age kudu_formal_live/g_helpers.h_status_age
witness: chformal -assert -remove kudu_formal_live/u_dut.* kudu_formal_live/u_live.* %d
witness: memory_map
witness: opt_clean
witness: setundef -undriven -anyseq

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_sequencer.sv
kudu_formal_reset.sv
kudu_props_live.sv
kudu_formal_live.sv
