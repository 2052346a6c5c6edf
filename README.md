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
| `tests/cases/` | test inputs written by this project |
| `tests/fixtures/` | test inputs taken from elsewhere (none yet) |
| `flow/` | elaboration script, timing constraints, OpenROAD flow settings |
| `doc/` | the specification |

## Build and test

Tools: Verilator 5.052, slang, Yosys with read_slang, Verible, g++, GNU make,
Python 3 with NumPy and scipy (1.17.1 was used).

    make lint test elab      # what CI runs (bash .ci/run installs and runs it)
    make test                # every unit and top-level run, ends "N passed, N failed"
    make run-<name>          # one run, e.g. make run-unit_ctrl

`make test` prints each run with PASS or FAIL and the figures it measured
(lines starting `MEASURED`).

## Status

Work in progress; see the known issues below.

## Known issues

None recorded yet.
