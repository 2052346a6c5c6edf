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
    make synth-<top>         # a companion top through synthesis and floorplan timing at 2,000 ps
    make pnr                 # release only: kudu_llrf laid out at both corners, gate-level checks

`make lint` and `make elab` take every `rtl/kudu_*.f` top; `make lint` also
checks the reStructuredText of the specifications. `make test` prints each
run with PASS or FAIL and the figures it measured (lines starting
`MEASURED`).

From a fresh clone of commit a20f7fc with an empty HOME and CI=true,
`bash .ci/run` took 26 min 46 s on this 8-core machine and closed on `49 passed, 0 failed`
(target: half an hour here, well inside two hours on two cores; the two-core time is not
measured, see known issues).

## kudu_llrf 1.0

Every feature of the requirements and of the specification is in RTL, wired
into `kudu_llrf` and exercised by a top-level test. Figures below were
measured by `bash .ci/run` on commit a20f7fc (its log's `MEASURED` lines) unless a row names another.

Sign-off targets (run by CI except `pnr` and `synth-<top>`):

| target | result | bar |
|---|---|---|
| `make lint` | Verilator -Wall, slang -Wextra (also with the formal blocks), Verible format, docutils on every specification: clean, all six tops | clean |
| `make elab` | Yosys read_slang, `check -assert`, no latch cells: clean, all six tops | clean |
| `make formal` | 27 of 27 SymbiYosys proofs (k-induction, PDR): the control units' key properties, each companion's swap or latch property, and on `kudu_llrf` with the datapath stubbed (`top.sby`): drive only in fill and flattop samples of a loaded, unaborted pulse; the active set changes only at the load; one completion and one interrupt per accepted trigger. Every property is also concurrent SVA run in Verilator (bound into every top-level build) | all proved |
| `make coverage` | 99.9 % of RTL lines (2,586 of 2,588) and 99.7 % of branches (1,101 of 1,104) over every `rtl/*.sv` after the 27 listed exclusions (93.7 %, 2,588 of 2,762, and 95.1 %, 1,115 of 1,173, before them); 77 of 77 test-plan cover points; per top in the target's report | 90 %, 90 %, all |
| `make mutants` | `kudu_llrf` draw of 30 (M04 redrawn on b6aa28e, its line having gone): 27 killed, 2 proved equivalent with eqy, 1 waived; companion draw of 10 (one control and one datapath fault per block): 8 killed, 2 proved equivalent with eqy; none unresolved (`tests/mutants/mutants.tsv`) | at most 2 waived |
| `make pnr` | on a layout of commit 7fd7b8f, whose kudu_llrf RTL differs from this commit only by one assertion inside an `ifndef SYNTHESIS` section and a `ifndef KUDU_TYPES_ONLY` guard around the package's pole tables (`git diff 7fd7b8f -- $(cat rtl/kudu_llrf.f)`), neither of which synthesis sees, so the netlist is the same: every net routed, 0 DRC, 0 global-route overflow, 0 antenna nets; setup slack +185 ps (WC) and +1,154 ps (BC), hold slack +57 ps (WC) and +27 ps (BC), with 400 ps delays on every port; 62,598 cells, 8,573 µm²; its routed netlist passes `top_closed_loop` at gate level in Verilator (`pnr-gl-harness`) and, started from X in Icarus, leaves reset with every control output known, the monitor port included (`pnr-gl-reset`, run from this commit on that layout) | routed, no DRC, no negative slack at WC and BC |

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
| longest write stall ridden out without capture overflow (AW/W held; B held) | 16.5 µs; 18.0 µs | 16 µs | `top_stall` |
| emulator update time | 41 cycles | at most 64 | `unit_emulator` |
| interlock pin to drive zero | 5 cycles (2 of them the synchronizer) | 4 after the synchronized edge | `top_errors` |
| abort index of every abort kind | equal to the model's prediction from the bus event's cycle, every case | exact | `top_errors`, `unit_seq` |
| decay stall level, 19-bit state / 32-bit state | 366 LSB / none | no stall | `model_selfcheck` |

Companion blocks (each figure from the run or target named):

| block | latency | with kudu_llrf | synthesis at 2,000 ps (`make synth-<top>`, floorplan) |
|---|---|---|---|
| `kudu_vsum` | strobe to IF 12 cycles (`unit_vsum`) | strobe to DAC 30 cycles with adc_delay 12 (`bench_vsum`, `system_bench`) | 35,384 cells, 4,466 µm², setup +540 ps, hold +31 ps |
| `kudu_predistort` | 12 cycles (`unit_predistort`) | flattop field error 6,727 LSB rms in bypass, 0.73 LSB rms with the inverse table, Saleh klystron (`bench_predistort`) | 20,240 cells, 4,064 µm² (four RAM macros included), setup +648 ps, hold +8 ps |
| `kudu_lsq` | one row per sample at SAMPLE_DIV ≥ 128 (`unit_lsq`) | ω½T −5.1·10⁻⁴ relative over the decay, detuning 1.5 Hz worst row; fill ω½T 7.2·10⁻⁴, F 1.9·10⁻³ (`bench_lsq`, NumPy solving Eq. (8)) | 26,236 cells, 3,417 µm², setup +683 ps, hold +31 ps |
| `kudu_detune_est` | 96 cycles per sample, 600 to the per-pulse record (`unit_detune_est`) | ω½T within 1.42·10⁻⁴ of the programmed value, per-sample detuning within 0.996 of the bound (`bench_detune_est`) | 37,353 cells, 4,792 µm², setup +330 ps, hold +31 ps |
| `kudu_interlock` | 4 cycles from the sample's mon_valid to the trip (`unit_interlock`) | monitor sample to zero drive 9 cycles; field trip and quench abort at the predicted index (`bench_interlock`) | 19,623 cells, 2,493 µm², setup +265 ps, hold +31 ps |

`system_bench` chains every block (eight probes into `kudu_vsum` into
`kudu_llrf`, its DAC into `kudu_predistort` and a klystron model, its monitor
port into `kudu_lsq`, `kudu_detune_est` and `kudu_interlock`, the trip into
`interlock_i`) over four pulses with host rewrites, a reset and an ignored
trigger, against the chained models, and ends with a field-limit trip: abort
index 210 as the model chain predicts, strobe to DAC 30 cycles.

Test runs: every `make run-<name>` of the test fragments (`tb/*/test.mk`,
`tb/unit/*/test.mk`, `tb/bench/*/test.mk`): the model self-checks, one or
more unit runs per unit, a bench per companion block, `system_bench`, and the
top-level cases `top_closed_loop`, `top_back_to_back`, `top_lengths`,
`top_rewrites`, `top_stall`, `top_errors`, `top_saturation`, `top_reset`,
`top_exact_pole`, `top_adc_delay`, `top_emu_sat` (their programs in
`tests/cases/`). All run with Verilator's assertions on and random initial
state, on fixed seeds.


## Known issues

Each line: what, and why. Runs listed in `tests/known_failures.txt` fail
without failing CI.

- After a pulse that ends on a fill or flattop sample (decay_len = 0) the DAC
  holds that sample's drive for the rest of its sample period, after `busy_o`
  has fallen; it returns to zero at the next DAC update (specification 8.1).
  The top-level drive proof is stated per sample for this reason.
- Liveness is not proved: `top.sby` proves that accepted triggers and
  completions pair up, not that every trigger completes; the top-level runs
  show every pulse completing.
- The top-level proofs run at SAMPLE_DIV 128 and 500 with BURST_LEN 8,
  MAX_SAMPLES 4096 and AXI_AW 32 only, with the datapath replaced by
  stand-ins that keep its timing; their helper invariants and the unit
  proofs' bind files name internal registers, so a rename breaks them.
- The harness reports, instead of predicting, an outcome that hinges on a
  latency the specification does not fix (last descriptor beat to acceptance,
  a table beat to the staging register, a capture entry freed in a push's own
  cycle); no case hit one.
- The capture buffers of an aborted pulse are checked as a written prefix
  within the capture FIFO's depth before the abort index, not word for word.
- `kudu_pole` meets its first-sample deadline with 3 cycles to spare at
  SAMPLE_DIV = 128 and adc_delay 0 (asserted by `a_deadline`); it also runs
  its once-per-pulse exponential for first-order pulses, which costs power
  only.
- The status record is held three times (sequencer, `status_o`, the capture
  unit's copy): area that could be trimmed.
- STATE_W is tested at 32 and 24 (`unit_emulator_w24`); other widths of the
  accepted range (DATA_W + 2 to 32) are not run.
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
- The companion blocks' timing is from `make synth-<top>` at floorplan only;
  none of them has been placed and routed by a project target.
- `kudu_pole` and `kudu_monitor` are in no mutant draw: the `kudu_llrf` draw
  kept its candidate filter and only redrew a line that had gone.
- `kudu_interlock_trip`'s run-counter (255), trip-count (65,535) and quiet-timer
  (2^24 − 1) saturations are not reached by `unit_interlock` (2 lines and 3
  branches uncovered, not excluded).
- The time of `bash .ci/run` on two cores has not been measured this
  release; the one timed run was on this 8-core machine (figure above). The
  test binaries build one per core; coverage (8), mutants (4) and formal (4)
  keep fixed job counts.
- Each companion bench and `system_bench` runs one seed; `system_bench` has
  no AXI error, stall, interlock clear or quench trip.
