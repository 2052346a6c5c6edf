# kudu-llrf

The digital core, in SystemVerilog, of a bench LLRF test set for
superconducting cavities: a pulsed I/Q controller and a built-in cavity
emulator, running as an AXI4 master against shared memory.

- Controller: I/Q detector at four IF samples per 250 kHz period, output
  calibrator C, set-point, GAIN and FF tables, input calibrator D, offset u0,
  saturating drive to the vector modulator (the controller of *Superconducting
  cavity driving with FPGA controller*, section 4.1).
- Emulator: Eq. (3) of the same paper, v_k = E_k·v_(k-1) + F·(u_k − ub_k), in
  a delta form with guard bits, broken-line detuning, beam loading, selectable
  against the ADC pins.
- Pulse engine: on each trigger a 128-byte descriptor is fetched and latched
  whole; tables stream through a 16-entry prefetch FIFO; captured u_k and v_k
  go back in INCR bursts; a status record is written and an interrupt raised.

Defaults: DATA_W = 18, STATE_W = 32, AXI_DW = 64, MAX_SAMPLES = 4096,
SAMPLE_DIV = 500 (one sample per µs at 500 MHz).

The specification is [doc/spec.rst](doc/spec.rst).

## Layout

| folder | what |
|---|---|
| `rtl/` | the design, one module per file; `rtl/kudu_llrf.f` is the file list |
| `tb/model/` | bit-true C++ reference model and its self-checks |
| `tb/dp/` | double-precision NumPy/scipy check of Eq. (3) |
| `tb/unit/` | unit testbenches (C++ on Verilator) |
| `tb/top/` | top-level C++ harness: AXI4 memory model, host model, scoreboard |
| `tests/` | `known_failures.txt` (runs that fail today, with reasons) and the mutant table; test stimulus is generated from fixed seeds inside the testbenches, so there are no `tests/cases/` or `tests/fixtures/` files yet |
| `tb/coverage/` | `make coverage`: report script, exclusions with reasons, the test plan of cover points |
| `flow/` | elaboration script, timing constraints, OpenROAD flow settings; `flow/formal/` (`make formal`), `flow/pnr/` (`make pnr`) |
| `doc/` | the specification |

## Build and test

Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, SymbiYosys with
bitwuzla and abc, eqy, Icarus Verilog, the OpenROAD flow scripts with ASAP7
(for `make pnr` only), g++, GNU make, Python 3 with NumPy and scipy (1.17.1
was used).

    make lint elab formal coverage mutants test   # what CI runs (bash .ci/run installs and runs it)
    make test                # every unit and top-level run, ends "N passed, N failed"
    make run-<name>          # one run, e.g. make run-unit_ctrl
    make pnr                 # release only: layout at both corners and gate-level checks

`make test` prints each run with PASS or FAIL and the figures it measured
(lines starting `MEASURED`). From a fresh clone with an empty HOME,
`bash .ci/run` took 14 min 55 s on this 8-core machine while a layout ran
alongside (target: half an hour).

## Status

Every unit of the specification is in RTL and wired into `kudu_llrf`; the
top-level harness runs the whole block against the AXI4 memory model and the
bit-true model.

Sign-off targets (run by CI except `pnr`):

| target | result | bar |
|---|---|---|
| `make lint` | Verilator -Wall, slang -Wextra (also with the formal blocks), Verible format: clean | clean |
| `make elab` | Yosys read_slang, `check -assert`, no latch cells: clean | clean |
| `make formal` | 11 of 11 SymbiYosys proofs (k-induction, PDR) of the control units' key properties, each also concurrent SVA run in Verilator | all proved |
| `make coverage` | 100 % of RTL lines and branches after the 14 listed exclusions (1,098 of 1,112 lines, 98.7 %, and 472 of 486 branches, 97.1 %, before them), 65 of 65 test-plan cover points | 90 %, 90 %, all |
| `make mutants` | 30 drawn faults: 27 killed, 2 proved equivalent with eqy, 1 waived (`tests/mutants/mutants.tsv`) | at most 2 waived |
| `make pnr` | on a layout of the earlier commit ef75ecd (`make pnr PNR_SKIP_FLOW=1` checks): every net routed, 0 DRC, 0 global-route overflow, setup slack +386 ps (WC) and +1,203 ps (BC), hold slack +50 ps (WC) and +20 ps (BC), 53,778 cells, 7,472 µm²; its routed netlist passes `top_closed_loop` at gate level in Verilator and, started from X in Icarus, leaves reset with every control output known; not re-run on this commit (see known issues) | routed, no DRC, no negative slack at WC and BC |

Figures measured by `make test` (each line of the run's log starting
`MEASURED`), against the targets of the requirements:

| figure | measured | target | run |
|---|---|---|---|
| ADC strobe to DAC update | 18 cycles, every sample | at most 32 | `unit_ctrl`, every `top_*` run |
| emulator against double-precision Eq. (3), NumPy and scipy.signal.lfilter | 0.502 LSB worst: RTL over 23 pulses, model over 25 | within 4 LSB of 18 bits | `unit_emulator_dp` (RTL), `model_dp` (model) |
| pulses with mixed settings over mid-pulse descriptor rewrites | 0 over 238 rewrites, 240 pulses | none over at least 200 | `top_rewrites` |
| longest read stall ridden out without underrun | 16.0 µs from mid-sample (stepped by 0.5 µs; 16.5 µs underruns); 15.95 µs at the worst of 7 phases against the tick (missed) | 16 µs | `top_stall`; `unit_prefetch_stall16` |
| longest write stall ridden out without capture overflow (AW/W held; B held) | 16.5 µs; 18.0 µs | 16 µs | `top_stall` |
| decay against \|v_0\|·exp(−ω½kT), ω½T programmed as 1 − exp(−ω½T), no detuning | 0.50 LSB | within 1 LSB | `unit_emulator` |
| emulator update time | 41 cycles | at most 64 | `unit_emulator` |
| interlock pin to drive zero | 5 cycles (2 of them the synchronizer) | 4 after the synchronized edge | `top_errors` |
| decay stall level, 19-bit state / 32-bit state | 366 LSB / none | no stall | `model_selfcheck` |

Test runs: `model_selfcheck`, `model_dp`, `unit_round_sat`, `unit_mul`,
`unit_cmul`, `unit_sync`, `unit_fifo`, `unit_timer`, `unit_detector`,
`unit_ctrl`, `unit_detuning`, `unit_emulator`, `unit_emulator_w24`,
`unit_emulator_dp`, `unit_emulator_decay_exp`, `unit_seq`, `unit_desc_fetch`,
`unit_axi_master`, `unit_prefetch`, `unit_prefetch_stall16`, `unit_capture`, and the top-level cases `top_closed_loop`,
`top_back_to_back`, `top_lengths` (1 sample to a 4,096-sample pulse at
SAMPLE_DIV = 500), `top_rewrites`, `top_stall`, `top_errors`,
`top_saturation` (GAIN ±250), `top_reset`. All run with Verilator's
assertions on and random initial state, on fixed seeds.

## Known issues

Each line: what, and why. Runs listed in `tests/known_failures.txt` fail
without failing CI.

- `unit_emulator_decay_exp` fails: the TESLA decay is 20.9 LSB from
  |v_0|·exp(−ω½kT); Eq. (3)'s pole (1 − ω½T) + iΔωT matches the exponential
  only to first order (the bit-true model shows the same 20.9 LSB; the RTL
  follows the exact discrete envelope within 0.66 LSB). Programming
  ω½T as 1 − exp(−ω½T) gives 0.50 LSB without detuning (spec section 6.4).
- The layout figures are from commit ef75ecd, before the last RTL changes
  (capture flush removed, sequencer abort fixes, package constants, assertion
  and cover-point sections); a full `make pnr` on this commit (over an hour,
  about 16 GB) has not been run.
- Mutant M01 (reset value of the ARPROT register) is waived: it shows only
  while ARVALID is low, where AXI gives the value no meaning.
- Formal proofs are per unit, under assumptions about each unit's partners;
  those assumptions are checked in simulation, not proved across units.
- The netlist gate-level run uses stand-in flip-flop models in Verilator
  (`flow/pnr/kudu_gl_flops.v`): Verilator 5.052 mis-orders the library's
  asynchronous-reset flip-flop primitives; Icarus uses the library's own.
- For bus-error and capture-overflow aborts the harness checks abort_index
  within a window and then arms the model with the block's own index.
- Emulator state saturation (|v| reaching 2) is silent: no status flag records
  it; the status record's 16 flag bits are all in use.
- STATE_W is tested at 32 and 24 (`unit_emulator_w24`); other widths of the
  accepted range (DATA_W + 2 to 32) are not run.
- An abort in the ~18 cycles between the active-set load and sample 0's
  DAC-load cycle reports abort_index 0, like an abort before the load; the
  model cannot tell the two apart, so the harness does not inject aborts there.
- `unit_prefetch_stall16` fails: the read stall ridden out at the worst phase
  is 15.95 µs, not 16 µs; a stall that starts just after a pop, with that
  pop's refill still in flight, finds 15 landed entries, so the 16-entry FIFO
  would need a 17th entry to cover it.
