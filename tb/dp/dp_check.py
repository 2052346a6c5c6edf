#!/usr/bin/env python3
"""Double-precision run of Eq. (3) of "Superconducting cavity driving with FPGA
controller", v_k = E_k v_(k-1) + F (u_k - ub_k), against an emulator trace;
reports the worst error in LSB of 18 bits (target at most 4)."""
import sys

import numpy as np
from scipy.signal import lfilter

TARGET_LSB = 4.0
LSB_18 = 2.0**-17
E_SCALE = 2.0**-34
SLOPE_SCALE = 2.0**-46
KEYS = ("data_w", "state_w", "w_half_t", "f_re", "f_im", "detune_start",
        "fill_slope", "flat_slope", "fill_len", "flat_len", "decay_len")


class TraceError(Exception):
    pass


def parse(path):
    """Pulses as (name, params, samples[n, 7]); any malformed line is an error."""
    pulses = []
    with open(path, encoding="ascii") as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            where = f"{path}:{number}"
            try:
                if fields[0] == "pulse" and len(fields) == 2:
                    pulses.append((fields[1], {}, []))
                elif fields[0] == "param" and len(fields) == 3 and pulses:
                    params = pulses[-1][1]
                    if fields[1] in params:
                        raise TraceError(f"{where}: repeated param {fields[1]}")
                    params[fields[1]] = int(fields[2])
                elif fields[0] == "s" and len(fields) == 8 and pulses:
                    pulses[-1][2].append([int(field) for field in fields[1:]])
                else:
                    raise TraceError(f"{where}: cannot parse: {line.strip()}")
            except ValueError as err:
                raise TraceError(f"{where}: not an integer: {line.strip()}") from err
    return pulses


def detuning(params, n_all):
    """Delta-omega_k T per sample: the start value at sample 0, then each later
    sample adds the slope of its own phase (fill, flattop; none in decay)."""
    fill = params["fill_len"]
    n_tab = fill + params["flat_len"]
    steps = np.zeros(n_all)
    index = np.arange(n_all)
    steps[(index >= 1) & (index < fill)] = params["fill_slope"] * SLOPE_SCALE
    steps[(index >= 1) & (index >= fill) & (index < n_tab)] = params["flat_slope"] * SLOPE_SCALE
    return params["detune_start"] * E_SCALE + np.cumsum(steps)


def run_pulse(name, params, samples):
    missing = [key for key in KEYS if key not in params]
    if missing:
        raise TraceError(f"pulse {name}: missing params {missing}")
    n_all = params["fill_len"] + params["flat_len"] + params["decay_len"]
    data = np.array(samples, dtype=np.int64).reshape(-1, 7)
    if n_all == 0 or len(data) != n_all:
        raise TraceError(f"pulse {name}: {len(data)} samples, expected {n_all}")
    if not np.array_equal(data[:, 0], np.arange(n_all)):
        raise TraceError(f"pulse {name}: sample indices not 0..{n_all - 1} in order")

    unit = 2.0**-(params["data_w"] - 1)
    drive = (data[:, 1] + 1j * data[:, 2]) * unit
    beam = (data[:, 3] + 1j * data[:, 4]) * unit
    v_trace = (data[:, 5] + 1j * data[:, 6]) * unit
    w_half_t = params["w_half_t"] * E_SCALE
    gain_f = (params["f_re"] + 1j * params["f_im"]) * E_SCALE
    excitation = gain_f * (drive - beam)

    if params["fill_slope"] == 0 and params["flat_slope"] == 0:
        method = "lfilter"
        pole = (1.0 - w_half_t) + 1j * params["detune_start"] * E_SCALE
        v_dp = lfilter(np.array([1.0 + 0j]), np.array([1.0 + 0j, -pole]), excitation)
    else:
        method = "loop"
        poles = (1.0 - w_half_t) + 1j * detuning(params, n_all)
        v_dp = np.empty(n_all, dtype=np.complex128)
        state = 0j
        for k in range(n_all):
            state = poles[k] * state + excitation[k]
            v_dp[k] = state

    diff = v_trace - v_dp
    worst = max(np.max(np.abs(diff.real)), np.max(np.abs(diff.imag))) / LSB_18
    peak = np.max(np.abs(v_dp)) / unit / 2.0**(params["data_w"] - 1)
    return worst, method, n_all, peak


def main(paths):
    if not paths:
        print("usage: dp_check.py TRACE [TRACE...]")
        return 2
    worst_all = 0.0
    count = 0
    failed = []
    try:
        for path in paths:
            for name, params, samples in parse(path):
                worst, method, n_all, peak = run_pulse(name, params, samples)
                count += 1
                worst_all = max(worst_all, worst)
                print(f"pulse {name:10s} n={n_all:5d} {method:7s} peak={peak:.3f} FS "
                      f"worst_lsb={worst:.3f}")
                if not worst <= TARGET_LSB:
                    failed.append(name)
    except (OSError, TraceError) as err:
        print(f"dp_check: {err}")
        print("RESULT FAIL dp_check: trace could not be checked")
        return 1
    if count == 0:
        print("RESULT FAIL dp_check: no pulses in the trace")
        return 1
    print(f"MEASURED dp_worst_lsb={worst_all:.3f} pulses={count} (target <= {TARGET_LSB:g})")
    if failed:
        print(f"RESULT FAIL dp_check: {len(failed)} of {count} pulses above "
              f"{TARGET_LSB:g} LSB: {' '.join(failed)}")
        return 1
    print(f"RESULT PASS dp_check: {count} pulses within {TARGET_LSB:g} LSB of double precision")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
