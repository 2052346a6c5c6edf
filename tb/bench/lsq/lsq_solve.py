"""Solves Eq. (8) in double precision from kudu_lsq's records of bench_lsq and
checks the identification against the programmed cavity (kudu_lsq
specification, sections 5.1 and 7): omega_half*T, the detuning line and F."""
import math
import sys

import numpy as np

MAX_ORDER = 3
PAIRS = {(1, 1): 0, (1, 2): 1, (1, 3): 2, (2, 2): 3, (2, 3): 4, (3, 3): 5}
E_LSB = 2.0**-34
HZ_PER_RAD = 1.0 / (2.0 * math.pi * 1e-6)  # one sample per microsecond
# Bounds of the specification's accuracy table.
BOUNDS = {
    "decay": {"w_half_rel": 1e-3, "detune_hz": 3.0},
    "fill": {"w_half_rel": 5e-3, "detune_hz": 3.0, "f_rel": 5e-3},
}


def read_pulses(path):
    pulses, cur = [], None
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "PULSE":
                cur = {"name": words[1], "range": int(words[3]), "order": int(words[5]), "dw": {}, "sum": {}}
            elif words[0] == "PROG":
                cur["w_half_t"], cur["f"] = int(words[2]), complex(int(words[4]), int(words[6])) * E_LSB
            elif words[0] == "REC":
                cur["rows"], cur["first"], cur["shift"] = int(words[2]), int(words[4]), int(words[6])
                cur["flags"] = [int(w) for w in words[12:17]]
            elif words[0] == "SUM":
                cur["sum"][words[1]] = [int(w) for w in words[2:]]
            elif words[0] == "DW":
                cur["dw"][int(words[1])] = int(words[2])
            elif words[0] == "END":
                pulses.append(cur)
    return pulses


def base_functions(n, shift, order):
    """b_0 .. b_L of section 5.2, integers."""
    s = min(shift, 12)
    b = [1, min(n, 2**s - 1) << (17 - s)]
    for _ in range(2, order + 1):
        b.append((b[-1] * b[1]) >> 17)
    return b[: order + 1]


def normal_equations(pulse):
    """Z^T Z and Z^T V of section 5.1 from the record, unknowns [a, c_0..c_L, F_r, F_i]."""
    order, s = pulse["order"], pulse["sum"]
    unknowns = order + 4
    ztz = [[0] * unknowns for _ in range(unknowns)]
    ztv = [0] * unknowns
    col_a, col_c, col_fr, col_fi = 0, 1, order + 2, order + 3

    def put(i, j, value):
        ztz[i][j] = ztz[j][i] = value

    put(col_a, col_a, s["zz_p"][0])
    put(col_a, col_fr, s["zz_q"][0])
    put(col_a, col_fi, -s["zz_r"][0])
    for j in range(order + 1):
        put(col_c, col_c + j, s["zz_p"][j])
        put(col_c + j, col_fr, s["zz_r"][j])
        put(col_c + j, col_fi, s["zz_q"][j])
        ztv[col_c + j] = s["zv_x"][j]
    for i in range(1, order + 1):
        for j in range(i, order + 1):
            put(col_c + i, col_c + j, s["zz_pp"][PAIRS[(i, j)]])
    put(col_fr, col_fr, s["zz_u"][0])
    put(col_fi, col_fi, s["zz_u"][0])
    ztv[col_a], ztv[col_fr], ztv[col_fi] = s["zv_s"][0], s["zv_g"][0], s["zv_h"][0]
    return ztz, ztv


def solve(pulse):
    ztz, ztv = normal_equations(pulse)
    order = pulse["order"]
    keep = list(range(order + 2)) if pulse["range"] == 0 else list(range(order + 4))  # decay: u = 0
    a = np.array([[float(ztz[i][j]) for j in keep] for i in keep])
    b = np.array([float(ztv[i]) for i in keep])
    scale = 1.0 / np.sqrt(np.diag(a))
    scaled = a * scale[:, None] * scale[None, :]
    z = np.linalg.solve(scaled, b * scale) * scale
    return z, np.linalg.cond(scaled)


def main():
    pulses = read_pulses(sys.argv[1])
    failures = []
    if sorted(p["name"] for p in pulses) != ["decay", "fill"]:
        failures.append("records: %s" % [p["name"] for p in pulses])
    for pulse in pulses:
        name, order = pulse["name"], pulse["order"]
        bound = BOUNDS[name]
        z, cond = solve(pulse)
        w_half_prog = pulse["w_half_t"] * E_LSB
        w_half_est = 1.0 - z[0]  # a = 1 - omega_half*T (Eq. (3), first-order pole)
        w_rel = (w_half_est - w_half_prog) / w_half_prog
        worst_hz, worst_row = 0.0, None
        for n in range(pulse["rows"]):
            k = pulse["first"] + n
            b = base_functions(n, pulse["shift"], order)
            est = sum(z[1 + j] * b[j] for j in range(order + 1))
            ref = pulse["dw"][k - 1] * E_LSB  # the row's u sample k - 1
            err_hz = abs(est - ref) * HZ_PER_RAD
            if err_hz > worst_hz:
                worst_hz, worst_row = err_hz, k
        print("MEASURED lsq_%s_w_half_t_rel_err=%.3e (bound %.0e; estimate %.7e, programmed %.7e)"
              % (name, w_rel, bound["w_half_rel"], w_half_est, w_half_prog))
        print("MEASURED lsq_%s_detune_worst_hz=%.3f (bound %.1f, at row k = %s, %d rows)"
              % (name, worst_hz, bound["detune_hz"], worst_row, pulse["rows"]))
        print("MEASURED lsq_%s_cond=%.3e (scaled Z^T Z)" % (name, cond))
        if abs(w_rel) > bound["w_half_rel"]:
            failures.append("%s: omega_half*T relative error %.3e" % (name, w_rel))
        if worst_hz > bound["detune_hz"] or worst_row is None:
            failures.append("%s: detuning error %.3f Hz" % (name, worst_hz))
        if "f_rel" in bound:
            f_est = complex(z[order + 2], z[order + 3])
            f_rel = abs(f_est - pulse["f"]) / abs(pulse["f"])
            print("MEASURED lsq_%s_f_rel_err=%.3e (bound %.0e; estimate %.6e%+.6ej, programmed %.6e%+.6ej)"
                  % (name, f_rel, bound["f_rel"], f_est.real, f_est.imag, pulse["f"].real, pulse["f"].imag))
            if f_rel > bound["f_rel"]:
                failures.append("%s: F relative error %.3e" % (name, f_rel))
        if any(pulse["flags"]):
            failures.append("%s: record flags %s" % (name, pulse["flags"]))
    status = "FAIL" if failures else "PASS"
    print("RESULT %s bench_lsq: Eq. (8) solved from %d records, %s"
          % (status, len(pulses), "; ".join(failures) if failures else "every figure within its bound"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
