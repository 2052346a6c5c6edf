#!/usr/bin/env python3
"""Double-precision run of Eq. (3) of "Superconducting cavity driving with FPGA
controller", v_k = E_k v_(k-1) + F (u_k - ub_k), against an emulator trace, in
both pole forms: first-order E_k = (1 - w_half T) + i dw_k T as Eq. (3) writes it,
and exact E_k = exp(-w_half T + i dw_k T) of the paper's Eq. (9). Reports the
worst error in LSB of 18 bits per form (target at most 4); a trace must hold
pulses of both forms."""
import sys

import numpy as np
from scipy.signal import lfilter

TARGET_LSB = 4.0
LSB_18 = 2.0**-17
E_SCALE = 2.0**-34
SLOPE_SCALE = 2.0**-46
FORMS = ("first-order", "exact")
KEYS = ("data_w", "state_w", "w_half_t", "f_re", "f_im", "detune_start",
        "fill_slope", "flat_slope", "fill_len", "flat_len", "decay_len", "pole_exact")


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


def poles(w_half_t, detune, exact):
    """E_k of the pulse's form from w_half T and dw_k T (scalars or arrays)."""
    if exact:
        return np.exp(-w_half_t + 1j * detune)
    return (1.0 - w_half_t) + 1j * detune


def run_pulse(name, params, samples):
    missing = [key for key in KEYS if key not in params]
    if missing:
        raise TraceError(f"pulse {name}: missing params {missing}")
    if params["pole_exact"] not in (0, 1):
        raise TraceError(f"pulse {name}: pole_exact must be 0 or 1")
    n_all = params["fill_len"] + params["flat_len"] + params["decay_len"]
    data = np.array(samples, dtype=np.int64).reshape(-1, 7)
    if n_all == 0 or len(data) != n_all:
        raise TraceError(f"pulse {name}: {len(data)} samples, expected {n_all}")
    if not np.array_equal(data[:, 0], np.arange(n_all)):
        raise TraceError(f"pulse {name}: sample indices not 0..{n_all - 1} in order")

    exact = params["pole_exact"] == 1
    unit = 2.0**-(params["data_w"] - 1)
    drive = (data[:, 1] + 1j * data[:, 2]) * unit
    beam = (data[:, 3] + 1j * data[:, 4]) * unit
    v_trace = (data[:, 5] + 1j * data[:, 6]) * unit
    w_half_t = params["w_half_t"] * E_SCALE
    gain_f = (params["f_re"] + 1j * params["f_im"]) * E_SCALE
    excitation = gain_f * (drive - beam)

    if params["fill_slope"] == 0 and params["flat_slope"] == 0:
        # Constant detuning: one pole, v = lfilter([1], [1, -E], F (u - ub)).
        method = "lfilter"
        pole = poles(w_half_t, params["detune_start"] * E_SCALE, exact)
        v_dp = lfilter(np.array([1.0 + 0j]), np.array([1.0 + 0j, -pole]), excitation)
    else:
        # Broken line: a time-varying pole, so the recursion runs as a loop.
        method = "loop"
        pole_k = poles(w_half_t, detuning(params, n_all), exact)
        v_dp = np.empty(n_all, dtype=np.complex128)
        state = 0j
        for k in range(n_all):
            state = pole_k[k] * state + excitation[k]
            v_dp[k] = state

    diff = v_trace - v_dp
    worst = max(np.max(np.abs(diff.real)), np.max(np.abs(diff.imag))) / LSB_18
    peak = np.max(np.abs(v_dp)) / unit / 2.0**(params["data_w"] - 1)
    return worst, method, n_all, peak, FORMS[1] if exact else FORMS[0]


def main(paths):
    if not paths:
        print("usage: dp_check.py TRACE [TRACE...]")
        return 2
    worst_form = {form: 0.0 for form in FORMS}
    count_form = {form: 0 for form in FORMS}
    lfilter_form = {form: 0 for form in FORMS}
    failed = []
    try:
        for path in paths:
            for name, params, samples in parse(path):
                worst, method, n_all, peak, form = run_pulse(name, params, samples)
                count_form[form] += 1
                lfilter_form[form] += method == "lfilter"
                worst_form[form] = max(worst_form[form], worst)
                print(f"pulse {name:16s} {form:11s} n={n_all:5d} {method:7s} peak={peak:.3f} FS "
                      f"worst_lsb={worst:.3f}")
                if not worst <= TARGET_LSB:
                    failed.append(name)
    except (OSError, TraceError) as err:
        print(f"dp_check: {err}")
        print("RESULT FAIL dp_check: trace could not be checked")
        return 1
    count = sum(count_form.values())
    for form in FORMS:
        print(f"MEASURED dp_worst_lsb_{form.replace('-', '_')}={worst_form[form]:.3f} "
              f"pulses={count_form[form]} lfilter={lfilter_form[form]} (target <= {TARGET_LSB:g})")
    print(f"MEASURED dp_worst_lsb={max(worst_form.values()):.3f} pulses={count} (target <= {TARGET_LSB:g})")
    missing = [form for form in FORMS if count_form[form] == 0 or lfilter_form[form] == 0
               or lfilter_form[form] == count_form[form]]
    if missing:
        print(f"RESULT FAIL dp_check: the trace does not cover both forms with constant and "
              f"broken-line detuning ({', '.join(missing)} missing)")
        return 1
    if failed:
        print(f"RESULT FAIL dp_check: {len(failed)} of {count} pulses above "
              f"{TARGET_LSB:g} LSB: {' '.join(failed)}")
        return 1
    print(f"RESULT PASS dp_check: {count} pulses ({count_form[FORMS[0]]} first-order, "
          f"{count_form[FORMS[1]]} exact) within {TARGET_LSB:g} LSB of double precision")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
