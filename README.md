# kudu-llrf

The digital core, in SystemVerilog, of a bench LLRF test set for
superconducting cavities: a pulsed I/Q controller and a built-in cavity
emulator, running as an AXI4 master against shared memory (`kudu_llrf`), and
the companion blocks that meet it at its pins.

- Controller: I/Q detector at four IF samples per 250 kHz period, output
  calibrator C, set-point, GAIN and FF tables, input calibrator D, offset u0,
  saturating drive to the vector modulator (the controller of *Superconducting
  cavity driving with FPGA controller*, section 4.1).
- Emulator: Eq. (3) of the same paper, v_k = E_k·v_(k-1) + F·(u_k − ub_k), in
  a delta form with guard bits, broken-line detuning, beam loading, selectable
  against the ADC pins. Per pulse, the pole is either Eq. (3)'s first-order
  (1 − ω½T) + iΔω_kT or the exact exp(−ω½T)·e^(iΔω_kT) of the paper's
  Eq. (9), formed in hardware by shift-and-add iterations.
- Pulse engine: on each trigger a 128-byte descriptor is fetched and latched
  whole; tables stream through a 16-entry prefetch FIFO and a staging
  register; captured u_k and v_k go back in INCR bursts; a 32-byte status
  record is written and an interrupt raised. A per-sample monitor port
  carries u_k, v_k, the sample index and phase to companion blocks.

Defaults: DATA_W = 18, STATE_W = 32, AXI_DW = 64, MAX_SAMPLES = 4096,
SAMPLE_DIV = 500 (one sample per µs at 500 MHz).

Companion blocks, each its own top with its own specification, model and
tests, meeting `kudu_llrf` only at its pins:

| top | what it does | specification |
|---|---|---|
| `kudu_vsum` | eight-cavity vector sum: per-channel detection and complex calibration, one rounding, the sum as the IF stream `kudu_llrf` takes | [doc/kudu_vsum.rst](doc/kudu_vsum.rst) |
| `kudu_predistort` | klystron AM/AM and AM/PM predistortion from a double-buffered table over \|u\|², on one-port RAM macros | [doc/kudu_predistort.rst](doc/kudu_predistort.rst) |
| `kudu_lsq` | least-squares accumulator: ZᵀZ and ZᵀV of Eqs. (7)–(8) over a chosen range, exact integer sums | [doc/kudu_lsq.rst](doc/kudu_lsq.rst) |
| `kudu_detune_est` | detuning and ω½T from the decay per Eq. (9), per sample and per pulse | [doc/kudu_detune_est.rst](doc/kudu_detune_est.rst) |
| `kudu_interlock` | field-limit, drive-limit and quench interlock with a latched trip | [doc/kudu_interlock.rst](doc/kudu_interlock.rst) |

The specification of `kudu_llrf` is [doc/spec.rst](doc/spec.rst).

## Layout

| folder | what |
|---|---|
| `rtl/` | the design, one module per file; `rtl/<top>.f` is each top's file list |
| `tb/model/` | bit-true C++ models of every top and their self-checks |
| `tb/dp/` | double-precision NumPy/scipy check of Eq. (3), both pole forms |
| `tb/unit/` | unit benches (C++ on Verilator), on the shared scaffolding `tb/unit/unit_bench.h` |
| `tb/top/` | top-level C++ harness of `kudu_llrf`: AXI4 memory model, host model, predictor and scoreboard; one wrapper for RTL and gate level |
| `tb/bench/` | each companion with `kudu_llrf`, both chains against their models |
| `tb/system/` | the system bench: every block chained |
| `tests/cases/` | the directed top-level cases and the TESLA parameter set, read by the harness at run time (format in `tests/cases/README`) |
| `tests/` | `known_failures.txt` (runs that fail today, with reasons) and `mutants/` (the mutation table) |
| `tb/coverage/` | `make coverage`: report script, exclusions with reasons, the test plan of cover points |
| `flow/` | elaboration script, constraints and OpenROAD flow settings per top; `flow/formal/` (`make formal`), `flow/pnr/` (`make pnr`, `make synth-<top>`) |
| `doc/` | the specifications |

## Build and test

Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, SymbiYosys with
bitwuzla and abc, eqy, Icarus Verilog, the OpenROAD flow scripts with ASAP7
(for `make pnr` and `make synth-<top>` only), g++, GNU make, Python 3 with
NumPy, scipy (1.17.1 was used) and docutils.

    make lint elab formal coverage mutants test   # what CI runs (bash .ci/run installs and runs it)
    make test                # every unit, bench and top-level run, ends "N passed, N failed"
    make run-<name>          # one run, e.g. make run-unit_ctrl
    make synth-<top>         # a companion top through clock-tree synthesis and its timing at 2,000 ps
    make pnr                 # release only: kudu_llrf laid out at both corners, gate-level checks

`make lint` and `make elab` take every `rtl/kudu_*.f` top; `make lint` also
checks the reStructuredText of the specifications. `make test` prints each
run with PASS or FAIL and the figures it measured (lines starting
`MEASURED`).

From a fresh clone of commit c456af9 with an empty HOME and CI=true,
`bash .ci/run` took 30 min 11 s on this 8-core machine with nothing else
running and closed on `67 passed, 0 failed` (target: half an hour here, well
inside two hours on two cores). Before that, two more ran side by side, each
pinned to its own cores with `taskset` (so `nproc` gives its count), and both
closed on `67 passed, 0 failed`: on six cores (`taskset -c 0-5`) in 31 min 2 s,
and on two cores (`taskset -c 6,7`) in 61 min 59 s.

## kudu_llrf 1.0

Every feature of the requirements and of the specification is in RTL, wired
into `kudu_llrf` and exercised by a top-level test. Figures below were
measured by `bash .ci/run` on commit c456af9 (its log's `MEASURED` lines) unless a row names another.

Sign-off targets (run by CI except `pnr` and `synth-<top>`):

| target | result | bar |
|---|---|---|
| `make lint` | Verilator -Wall, slang -Wextra (also with the formal blocks), Verible format, docutils on every specification: clean, all six tops | clean |
| `make elab` | Yosys read_slang, `check -assert`, no latch cells: clean, all six tops | clean |
| `make formal` | 34 of 34: 29 SymbiYosys proofs (k-induction, PDR) of the control units' key properties, each companion's swap or latch property, and on `kudu_llrf` with the datapath stubbed (`top.sby`): drive only in fill and flattop samples of a loaded, unaborted pulse and zero from the third cycle after a synchronized interlock in any phase; the active set changes only at the load; one completion and one interrupt per accepted trigger; on `kudu_sequencer` with abstract progress inputs (`live.sby`): every non-idle phase ends once its progress inputs come, and a pulse reaches done within start_delay·SAMPLE_DIV + (n_all − 1)·SAMPLE_DIV + 33 + D + S + 6 cycles of its trigger when the fetch, the drain's partners and the status write answer within F ≤ D, D and S cycles (any 16-bit values; the cycle bound proved at SAMPLE_DIV 128, the phase properties at 128 and 500); and 5 witnesses (a driven sample, an abort, a load and a completion of `top.sby`, and a two-sample pulse of `live.sby` reaching done at exactly its bound), each counted only when reached, so no top-level proof passes vacuously. Every property is also concurrent SVA run in Verilator (bound into every top-level build), guarded so that none fires after a reset of any width | all proved, all witnesses reached |
| `make coverage` | 100.0 % of RTL lines (2,605 of 2,605) and 100.0 % of branches (1,110 of 1,110) over every `rtl/*.sv` after the 26 listed exclusions (93.8 %, 2,606 of 2,778, and 95.5 %, 1,124 of 1,177, before them); 79 of 79 test-plan cover points; per top in the target's report | 90 %, 90 %, all |
| `make mutants` | `kudu_llrf` draw of 30 (M04 redrawn on b6aa28e, its line having gone): 27 killed, 2 proved equivalent with eqy, 1 waived; companion draw of 10 (one control and one datapath fault per block): 8 killed, 2 proved equivalent with eqy; `kudu_pole` and `kudu_monitor` draw of 6 (3 control, 3 datapath, from 212 candidate lines): 5 killed, 1 proved equivalent with eqy; reported faults (faults once found to pass every test, never waived): 1, killed; none unresolved (`tests/mutants/mutants.tsv`) | at most 2 waived per draw, 1 in the pole and monitor draw |
| `make pnr` | the full stock flow on commit d597b5d, whose `rtl/`, `flow/config.mk`, `flow/constraint.sdc` and `flow/pnr/` are this commit's; then `pnr-check`, `pnr-gl-harness` and `pnr-gl-reset` from commit 23d2664 on that layout (`PNR_SKIP_FLOW=1`), whose `tb/top/`, `tb/model/` and `flow/pnr/` are this commit's: every net routed, 0 DRC, 0 global-route overflow, 0 antenna nets; setup slack +187 ps (WC) and +982 ps (BC), hold slack +59 ps (WC) and +25 ps (BC), with -max 400 ps and -min 0 ps (inputs) / −30 ps (outputs) delays on every port, all 208 inputs and 650 outputs with a -min delay in the final constraints; port paths' hold slack +196 / +343 ps (WC, in / out) and +72 / +179 ps (BC); 67,357 cells, 8,949 µm²; its routed netlist passes `top_closed_loop` at gate level in Verilator with every check of the top harness, the reset values of specification 3 included (`pnr-gl-harness`, 2,874 samples against the model) and, started from X in Icarus, leaves reset with every control output known, the monitor port included (`pnr-gl-reset`, 8,796 checks over 290 control bits) | routed, no DRC, no negative slack at WC and BC |

Figures measured by `make test` (each line of the run's log starting
`MEASURED`), against the targets of the requirements:

| figure | measured | target | run |
|---|---|---|---|
| ADC strobe to DAC update | 18 + adc_delay cycles, every sample: 18, 25 and 32 at delays 0, 7 and 14 | at most 32 | `top_adc_delay`, `unit_ctrl`, every `top_*` run |
| emulator against double-precision Eq. (3), NumPy and scipy.signal.lfilter | 0.502 LSB worst, both pole forms: RTL over 30 pulses, model over 30 | within 4 LSB of 18 bits | `unit_emulator_dp` (RTL), `model_dp` (model) |
| exact-pole decay against \|v_0\|·exp(−ω½kT), TESLA, 4,096 samples from 0.95 of full scale | 0.694 LSB worst at detuning 0, ±300 Hz and both ends of the range; phase steps within 0.90 of the bound the specification derives | within 1 LSB | `unit_emulator_decay_exp` |
| first-order decay against \|E\|^k | 0.666 LSB; its gap to the exponential, 31.9 LSB at 0.95 of full scale, is the form's property (specification 6.4) | within 1 LSB of \|E\|^k | `unit_emulator_decay_first` |
| exact pole E_k against exp(−ω½T)·e^(iΔω_kT), 3,176 (a, d) pairs | magnitude 2^-32.99, phase 2^-33.47 | 2^-31 (specification 6.7) | `model_selfcheck`; RTL bit for bit in `unit_pole` |
| pulses with mixed settings over mid-pulse descriptor rewrites | 0 over 241 rewrites, 260 pulses | none over at least 200 | `top_rewrites` |
| read stall of 16 µs at every phase against the tick | ridden out at all 26 phases (`top_stall`); the longest ridden out at the worst of 25 phases is 16.94 µs (`unit_prefetch_stall16`); 17.0 µs from mid-sample | 16 µs | `top_stall`, `unit_prefetch_stall16` |
| write stall of 16 µs at every phase against the tick and the capture push (AW/W held; B held) | ridden out at all 31 phases on each channel (16 spread over the sample, 15 around the push); at the worst phase (AW/W: two cycles after the push) the longest ridden out is 16.98 µs (AW/W) and 18.95 µs (B); 17.0 µs and 18.0 µs from mid-sample | 16 µs | `top_stall` |
| emulator update time | 41 cycles | at most 64 | `unit_emulator` |
| interlock pin to drive zero | 5 cycles (2 of them the synchronizer) | 4 after the synchronized edge | `top_errors` |
| abort index of every abort kind | equal to the model's prediction from the bus event's cycle, every case | exact | `top_errors`, `unit_seq` |
| decay stall level, 19-bit state / 32-bit state | 366 LSB / none | no stall | `model_selfcheck` |

Companion blocks (each figure from the run or target named):

| block | latency | with kudu_llrf | at 2,000 ps after clock-tree synthesis and hold repair, placement-estimated wires, port delays -max 400 ps, -min 0 / −30 ps (`make synth-<top>`) |
|---|---|---|---|
| `kudu_vsum` | strobe to IF 12 cycles (`unit_vsum`) | strobe to DAC 30 cycles with adc_delay 12 (`bench_vsum`, `system_bench`) | 39,672 cells, 4,891 µm², setup +108 ps, hold +5.0 ps (2,724 hold cells; HB4xp67 let through the platform's don't-use list by `flow/kudu_vsum/config.mk`, hold repaired to a 5 ps target; run on c456af9) |
| `kudu_predistort` | 12 cycles (`unit_predistort`) | flattop field error 6,727 LSB rms in bypass, 0.73 LSB rms with the inverse table, Saleh klystron (`bench_predistort`) | 22,412 cells, 4,218 µm² (four RAM macros included), setup +404 ps, hold +0.2 ps |
| `kudu_lsq` | one row per sample at SAMPLE_DIV ≥ 128 (`unit_lsq`) | ω½T −5.1·10⁻⁴ relative over the decay, detuning 1.5 Hz worst row; fill ω½T 7.2·10⁻⁴, F 1.9·10⁻³ (`bench_lsq`, NumPy solving Eq. (8)) | 29,516 cells, 3,708 µm², setup +421 ps, hold +0.3 ps |
| `kudu_detune_est` | 96 cycles per sample, 600 to the per-pulse record (`unit_detune_est`) | ω½T within 1.42·10⁻⁴ of the programmed value, per-sample detuning within 0.996 of the bound (`bench_detune_est`) | 40,237 cells, 5,070 µm², setup +130 ps, hold +0.02 ps |
| `kudu_interlock` | 4 cycles from the sample's mon_valid to the trip (`unit_interlock`) | monitor sample to zero drive 9 cycles; field trip and quench abort at the predicted index (`bench_interlock`) | 24,335 cells, 2,838 µm², setup +67 ps, hold +0.1 ps |

`system_bench` chains every block (eight probes into `kudu_vsum` into
`kudu_llrf`, its DAC into `kudu_predistort` and a klystron model, its monitor
port into `kudu_lsq`, `kudu_detune_est` and `kudu_interlock`, the trip into
`interlock_i`) over four pulses with host rewrites, a reset and an ignored
trigger, against the chained models, and ends with a field-limit trip: abort
index 210 as the model chain predicts, strobe to DAC 30 cycles.
`system_bench_faults` runs six pulses through the same chain: a read stall
of 16 sample periods ridden out (the tightest entry landed 124 cycles before
its tick); an RRESP error on a GAIN beat and a BRESP error on a capture burst,
aborting at indices 233 and 451 as the model chain predicts from the
handshake, drive zero 5 cycles after it; a field trip (abort 210) released by
`kudu_interlock`'s clear 257 cycles after it, after which the next pulse runs
to the end; and a quench in decay tripping the decay cause (trip 545, abort
546). `kudu_lsq` closes each aborted pulse at `busy_o`'s fall with the rows up
to the abort, and `kudu_detune_est` writes no record for it. In every
scenario `busy_o` is checked every cycle against the specification's timing
(up at the accepted trigger's synchronized edge + 1, down at the status
write's B handshake + 4), and `kudu_lsq`'s model takes that predicted busy.

Test runs: every `make run-<name>` of the test fragments (`tb/*/test.mk`,
`tb/unit/*/test.mk`, `tb/bench/*/test.mk`): the model self-checks, one or
more unit runs per unit, a bench per companion block on two seeds
(`bench_<block>`, `bench_<block>_seed2`), `system_bench` and
`system_bench_seed2` (the chain), `system_bench_faults` and
`system_bench_faults_seed2`, and the top-level cases `top_closed_loop`, `top_back_to_back`, `top_lengths`,
`top_rewrites`, `top_stall`, `top_errors`, `top_saturation`, `top_reset`,
`top_exact_pole`, `top_adc_delay`, `top_emu_sat`, `top_last_push`,
`top_late_trigger`, `top_interlock_idle`, `top_capture_edge`,
`top_interlock_trigger` (their programs in `tests/cases/`), and the reset
bench `tb/reset/` (`reset_trigger_div128`, `reset_trigger_div500`: `trig_i`
held high through a reset in every phase; `reset_trigger_edge_div128`,
`reset_trigger_edge_div500`: resets asserted or released on the cycles around
a rising edge of `trig_i` (before, with and after it at the pin, at and after
each synchronizer flop's capture edge, at the sequencer's edge), over idle and
over the done phase, 108 scenarios each; `reset_short`: resets shorter than a
cycle, at a clock edge and before the first edge, from random state; all with
the top-level properties bound and the model run over every tick after each
reset). The top-level runs and the reset bench check every output value that
the specification fixes in reset (section 3). The top-level runs check the
emulator's outputs held between updates and zero from a release to the first
update; the reset bench checks in every cycle from a release that `emu_if_o`
and `emu_v_*_o` stay zero up to the update of the first fill or flattop
sample, `status_o` up to the first done and the monitor payload up to the
first `mon_valid_o`, and that the emulator outputs and the monitor payload
hold between their strobes. Every top-level pulse's done cycle is checked
against the status write's B handshake + 3 (specification 8.1). Every unit
bench of a companion block starts with short resets of four shapes from
random state; `unit_lsq` checks `done_o`, `record_o` and `active_o` at their
reset values at every moment of every shape, with every input random while
`rst_ni` is low; `unit_interlock` drives each run counter, the quiet timer
and the trip count past saturation. All run with Verilator's assertions on and random initial
state, on fixed seeds.


## Known issues

Each line: what, and why. Runs listed in `tests/known_failures.txt` fail
without failing CI.

- After a pulse that ends on a fill or flattop sample (decay_len = 0) the DAC
  holds that sample's drive for the rest of its sample period, after `busy_o`
  has fallen; it returns to zero at the next DAC update, or three cycles after
  a synchronized `interlock_i` (specification 8.1). The top-level drive proof
  is stated per sample for this reason.
- Liveness is proved for `kudu_sequencer` only (`live.sby`), with the fetch,
  drain and status response bounds as assumptions: that the descriptor fetch,
  prefetch, capture and AXI master meet them when memory answers within a
  bound is not proved. The cycle bound is proved at SAMPLE_DIV 128; at 500 it
  left the solver undecided after 15 minutes, so only the phase properties are
  proved there. Its helper invariants name internal registers.
- The top-level proofs run at SAMPLE_DIV 128 and 500 with BURST_LEN 8,
  MAX_SAMPLES 4096 and AXI_AW 32 only, with the datapath replaced by
  stand-ins that keep its timing; their helper invariants and the unit
  proofs' bind files name internal registers, so a rename breaks them.
- The harness reports, instead of predicting, an outcome that hinges on a
  latency the specification does not fix (last descriptor beat to acceptance,
  a table beat to the staging register, and the master's take of a v burst's
  last W beat where the W channel leaves it open, specification 9); no case
  hit one. `top_capture_edge` places its stalls from the block's stall-release
  to take timing (3 and 17 cycles) as the specification's W-stage rules give
  it; a change there fails the run's capture-slack check.
- The capture buffers of an aborted pulse are checked as a written prefix
  within the capture FIFO's depth before the abort index, not word for word.
- `kudu_pole` meets its first-sample deadline with 3 cycles to spare at
  SAMPLE_DIV = 128 and adc_delay 0 (asserted by `a_deadline`); it also runs
  its once-per-pulse exponential for first-order pulses, which costs power
  only.
- The status record is held three times (sequencer, `status_o`, the capture
  unit's copy): area that could be trimmed.
- STATE_W is tested at 32 and 24 (`unit_emulator_w24`); other widths of the
  accepted range (DATA_W + 2 to 32) are not run. The emulator's accuracy
  (within 4 LSB of double precision, 1 LSB of |v_0|·exp(−ω½kT)) holds at 32
  only: a narrower state stalls in decay at
  0.5/ω½T state LSB (specification 2 and 6.4).
- The netlist gate-level run uses stand-in flip-flop models in Verilator
  (`flow/pnr/kudu_gl_flops.v`): Verilator 5.052 mis-orders the library's
  asynchronous-reset flip-flop primitives; Icarus uses the library's own.
- `kudu_vsum`: strobes closer than 16 cycles give undefined outputs and are
  flagged only by an assertion; DATA_W 16 and 17 are proved (the swap) but not
  simulated.
- `kudu_predistort`: synthesizes at DEPTH = 256 only (one macro shape), using
  36 of each macro word's 64 bits; its top table segment is not interpolated
  (by its specification).
- `kudu_lsq`: the flattop range is ill-conditioned and not judged; behind
  `kudu_vsum` its default decay range misses the ω½T bound (−1.46·10⁻³ against
  10⁻³ in `system_bench`) while a window from decay row 3 meets it; its
  accumulators are wider than the fields need.
- `kudu_detune_est`: with L = 1 the per-sample detuning error reaches 0.996 of
  its bound on `bench_detune_est`; ω½T misses 0.1 % near the ends of the
  detuning range (about 19 kHz), as its specification states; its sums are
  held twice.
- The companion blocks' timing is from `make synth-<top>` after clock-tree
  synthesis on placement-estimated wires; none of them has been routed by a
  project target. The hold repair pads port paths to zero margin only (hold
  +0.02 to +0.3 ps; `kudu_vsum` repaired to a 5 ps target), so routing will
  move those figures. For `kudu_vsum` a repair to zero read +0.32 ps in the
  flow's figure and −0.30 ps on a port path when its saved database was timed
  again with the wires re-estimated; the other companions were not timed
  again that way.
- `kudu_vsum` pads its 512 input bits for hold with 2,720 HB4xp67 cells,
  which only its own flow settings let through the platform's don't-use list
  (with BUFx2 alone the repair stopped at the resizer's limit, hold −91 ps).
  The padding costs the input paths setup: +108 ps is left at WC, on
  `ch_data_i` into a detector, against +317 ps on the multiplier stage. Not
  routed, so the congestion the platform drops `*xp*` cells for is not
  measured.
- The emulator state's reset value was seen at no port: set to all ones (−1 state
  LSB) on a copy it passed `reset_short`, `reset_trigger_div128`,
  `reset_trigger_edge_div128` (every tick against the model), `top_reset` and
  `unit_emulator`: it rounds to output zero until a pulse's first sample
  clears it; no equivalence proof was run.
- `bash .ci/run` takes 30 min 11 s on this machine alone, 11 s over the
  half-hour aim: the runs, the mutant draw and the liveness proofs added
  since c841e97 (22 min 39 s with 55 runs) put it there; no run was trimmed.
- The two-core CI time (61 min 59 s) was measured on two cores of this 8-core
  machine with a six-core CI on the remaining cores, not on a two-core machine;
  coverage, formal and mutants follow `nproc` (formal and mutants at most 4).
- The second seeds of the companion benches and `system_bench` change the
  memory model's timing and each bench's random draws only, not the pulses'
  sample counts; `system_bench_faults`' error responses land mid-sample, not
  at a decision-cycle edge.
- `system_bench` predicts `busy_o`'s fall only for pulses that write a status
  record (its scenarios run no other kind): without one, done waits on the
  drain's idle conditions, which the pins do not show; such a pulse would fail
  the busy check, not pass it.
- `unit_lsq`'s short-reset case could not be shown failing before the
  companion assertion guards: `kudu_lsq`'s assertions already had them; it was
  shown failing with its guards removed.
- The worst phase of the write-stall sweep moves by a few cycles with the
  seed (the memory's random AW/W ready); the figures are from seed 106.
