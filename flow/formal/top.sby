# kudu_llrf top level, on the whole control with the per-sample arithmetic
# replaced by stand-ins of the same timing and free data (multipliers, detector,
# detuning, pole, emulator: kudu_formal_top_*.sv) and a legal but arbitrary AXI4
# slave (kudu_formal_top.sv); properties in kudu_formal_top_sva.sv.
#   drive: the DAC is non-zero only with a fill or flattop sample of a pulse
#          whose active set was loaded, and zero from the third cycle after an
#          abort (k-induction with the schedule invariants of kudu_formal_top.sv
#          and the sequencer's own, proved with it).
#   set:   the active set changes only after the load, which comes once per
#          pulse at the pre-tick of wait-start before sample 0 with nothing in
#          flight, takes the shadow whole; the shadow moves only in fetch.
#   count: accepted triggers minus completions is 0 or 1 (1 exactly while busy),
#          status_o changes only at a completion (and in the cycle after, only
#          to count a trigger seen in the done cycle), irq_o rises only at and
#          with every completion of a pulse with irq_en, falls only after an
#          ack (PDR).
#   witness_*: the drive in fill, the drive as an abort ages, the load and a
#          completion with its interrupt happen at all in this environment, so
#          no proof above passes vacuously. Each asserts that its case never
#          happens and expects FAIL: the counterexample is the witness, and
#          make formal counts the task as passed only then (REACHED).
# The other units' own properties are proved by their .sby files and removed.
# SAMPLE_DIV = 128 (the legal minimum); the *500 tasks at the default 500.
[tasks]
drive induct
set induct
count pdr
drive500 induct
set500 induct
count500 pdr
witness_drive witness
witness_abort witness
witness_load witness
witness_done witness

[options]
~witness: mode prove
witness: mode bmc
witness: expect fail
witness: vcd_sim on
induct: depth 4
witness: depth 160

[engines]
induct: smtbmc bitwuzla
pdr: abc pdr
witness: abc bmc3

[script]
drive: read_slang -DFORMAL -DSYNTHESIS -G CHECK_DRIVE=1 -G CHECK_SET=0 -G CHECK_COUNT=0 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
set: read_slang -DFORMAL -DSYNTHESIS -G CHECK_DRIVE=0 -G CHECK_SET=1 -G CHECK_COUNT=0 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
count: read_slang -DFORMAL -DSYNTHESIS -G CHECK_DRIVE=0 -G CHECK_SET=0 -G CHECK_COUNT=1 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
drive500: read_slang -DFORMAL -DSYNTHESIS -G SAMPLE_DIV=500 -G CHECK_DRIVE=1 -G CHECK_SET=0 -G CHECK_COUNT=0 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
set500: read_slang -DFORMAL -DSYNTHESIS -G SAMPLE_DIV=500 -G CHECK_DRIVE=0 -G CHECK_SET=1 -G CHECK_COUNT=0 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
count500: read_slang -DFORMAL -DSYNTHESIS -G SAMPLE_DIV=500 -G CHECK_DRIVE=0 -G CHECK_SET=0 -G CHECK_COUNT=1 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
witness_drive: read_slang -DFORMAL -DSYNTHESIS -G CHECK_DRIVE=0 -G CHECK_SET=0 -G CHECK_COUNT=0 -G WITNESS=1 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
witness_abort: read_slang -DFORMAL -DSYNTHESIS -G CHECK_DRIVE=0 -G CHECK_SET=0 -G CHECK_COUNT=0 -G WITNESS=2 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
witness_load: read_slang -DFORMAL -DSYNTHESIS -G CHECK_DRIVE=0 -G CHECK_SET=0 -G CHECK_COUNT=0 -G WITNESS=3 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
witness_done: read_slang -DFORMAL -DSYNTHESIS -G CHECK_DRIVE=0 -G CHECK_SET=0 -G CHECK_COUNT=0 -G WITNESS=4 --top kudu_formal_top kudu_pkg.sv kudu_round_sat.sv kudu_formal_top_mul.sv kudu_formal_top_cmul.sv kudu_sync.sv kudu_storage.sv kudu_fifo.sv kudu_sample_timer.sv kudu_formal_top_detector.sv kudu_ctrl_path.sv kudu_formal_top_detuning.sv kudu_formal_top_pole.sv kudu_formal_top_emulator.sv kudu_monitor.sv kudu_axi_master.sv kudu_desc_fetch.sv kudu_prefetch.sv kudu_capture.sv kudu_sequencer.sv kudu_llrf.sv kudu_formal_reset.sv kudu_formal_top_sva.sv kudu_formal_top.sv
prep -top kudu_formal_top
induct: chformal -assert -remove kudu_formal_top/u_llrf.* kudu_formal_top/u_llrf.u_sequencer.* %d
pdr: chformal -assert -remove kudu_formal_top/u_llrf.*
witness: chformal -assert -remove kudu_formal_top/u_llrf.*
# The ABC engines' traces: a read past the end of a memory (the prefetch
# staging registers, three streams on a two-bit index) leaves bits undriven
# that the AIGER model would make free without a name, and the trace
# conversion stops on them. Free them here, named, as the flow would anyway.
pdr: memory_map
pdr: opt_clean
pdr: setundef -undriven -anyseq
witness: memory_map
witness: opt_clean
witness: setundef -undriven -anyseq

[files]
../../rtl/kudu_pkg.sv
../../rtl/kudu_round_sat.sv
kudu_formal_top_mul.sv
kudu_formal_top_cmul.sv
../../rtl/kudu_sync.sv
../../rtl/kudu_storage.sv
../../rtl/kudu_fifo.sv
../../rtl/kudu_sample_timer.sv
kudu_formal_top_detector.sv
../../rtl/kudu_ctrl_path.sv
kudu_formal_top_detuning.sv
kudu_formal_top_pole.sv
kudu_formal_top_emulator.sv
../../rtl/kudu_monitor.sv
../../rtl/kudu_axi_master.sv
../../rtl/kudu_desc_fetch.sv
../../rtl/kudu_prefetch.sv
../../rtl/kudu_capture.sv
../../rtl/kudu_sequencer.sv
../../rtl/kudu_llrf.sv
kudu_formal_reset.sv
kudu_formal_top_sva.sv
kudu_formal_top.sv
