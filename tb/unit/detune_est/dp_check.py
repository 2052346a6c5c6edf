"""Double-precision check of the kudu_detune_est bit-true model.

Reads the model's trace and checks, in NumPy double precision, the
specification's computation bounds (section 11.2): the angle against
arg(w)/L, the log-magnitude against ln P, the clamps, and each record's three
estimates against a least-squares fit of the fitted samples (section 7: the
exact solution rounded once, so within half an LSB).
"""
import sys

import numpy as np


def main(path):
    samples, fits, records = [], [], []
    pulse_fits = []
    with open(path) as trace:
        for line in trace:
            part = line.split()
            if part[0] == "S":
                samples.append([int(x) for x in part[1:]])
            elif part[0] == "F":
                pulse_fits.append([int(x) for x in part[1:]])
            elif part[0] == "R":
                records.append([int(x) for x in part[1:]])
                fits.append(np.array(pulse_fits, dtype=np.float64).reshape(-1, 3))
                pulse_fits = []
    if not samples or not records:
        print("RESULT FAIL unit_detune_est_dp: empty trace")
        return 1
    s = np.array(samples, dtype=np.float64)
    lag = s[:, 0] + 1.0
    has_pred = s[:, 1] > 0
    w_re, w_im = s[:, 4], s[:, 5]
    dw, sat, ln, mag, pmag = s[:, 6], s[:, 7] > 0, s[:, 8], s[:, 9], s[:, 10]
    fails = 0

    # Angle: |dw 2^-34 - arg(w)/L| <= 2^-32/(|y_k||y_(k-L)|)/L + 2^-33, |y| a
    # fraction of full scale, for every sample with a predecessor and no clamp.
    ok = has_pred & ~sat & (mag > 0) & (pmag > 0)
    amp = np.sqrt(mag[ok]) / 2.0**17
    pamp = np.sqrt(pmag[ok]) / 2.0**17
    ref = np.arctan2(w_im, w_re) / lag
    err = np.abs(dw[ok] * 2.0**-34 - ref[ok])
    bound = 2.0**-32 / (amp * pamp) / lag[ok] + 2.0**-33
    fails += int((err > bound).sum())
    ratio = np.max(err / bound) if ok.any() else float("nan")
    # Clamps: only where the angle is outside the E-format range or w_re < 0.
    # w = 0 has no angle: the steps (y >= 0 at every step) take z to the sum of
    # the table, which clamps to 2^31 - 1.
    zero_w = has_pred & (w_re == 0) & (w_im == 0)
    fails += int((zero_w & ~(sat & (dw == 2.0**31 - 1))).sum())
    # A clamp (or a value not clamped) is right within the sample's own bound.
    with np.errstate(divide="ignore"):
        bound_all = 2.0**-32 / (np.sqrt(mag * pmag) / 2.0**34) / lag + 2.0**-33
    clamp = has_pred & sat & ~zero_w
    outside = (w_re < 0) | (np.abs(ref) + bound_all >= 2.0**-3)
    fails += int((clamp & ~outside).sum())
    inside_far = has_pred & ~sat & ~zero_w & (np.abs(ref) - bound_all > 2.0**-3)
    fails += int(inside_far.sum())
    # Zero angle without a predecessor.
    fails += int((~has_pred & (dw != 0)).sum())

    # Log-magnitude: |ln 2^-26 - ln P| <= 2^-27 + 2^-31; ln 0 = 0.
    pos = mag > 0
    ln_err = np.abs(ln[pos] * 2.0**-26 - np.log(mag[pos]))
    ln_bound = 2.0**-27 + 2.0**-31
    fails += int((ln_err > ln_bound).sum())
    fails += int((ln[~pos] != 0).sum())

    # Records: the least-squares line through the fitted (j, ln) and (j, dw).
    rec_err = [0.0, 0.0, 0.0]
    for rec, fit in zip(records, fits):
        fit_ok, n_fit, w_half_t, dw_start, dw_slope, wh_sat, start_sat, slope_sat = rec
        if n_fit != len(fit):
            fails += 1
            continue
        if n_fit < 2:
            fails += int(fit_ok != 0 or w_half_t != 0 or dw_start != 0 or dw_slope != 0)
            continue
        j = fit[:, 0]
        jc = j - j.mean()
        sjj = np.dot(jc, jc)
        slope_l = np.dot(jc, fit[:, 1] - fit[:, 1].mean()) / sjj
        slope_d = np.dot(jc, fit[:, 2] - fit[:, 2].mean()) / sjj
        start_d = fit[:, 2].mean() - slope_d * j.mean()
        want = [-slope_l * 128.0, start_d, slope_d * 4096.0]
        got = [w_half_t, dw_start, dw_slope]
        sats = [wh_sat, start_sat, slope_sat]
        for index in range(3):
            lim = 2.0**31
            if want[index] >= lim - 0.5 or want[index] < -lim - 0.5:
                fails += int(not sats[index])
                continue
            error = abs(got[index] - want[index])
            tol = 0.5 + 1e-9 * abs(want[index]) + 1e-6
            rec_err[index] = max(rec_err[index], error)
            fails += int(error > tol or sats[index])

    print("MEASURED detune_est_model_angle_err_over_bound=%.3f (over %d samples)" % (ratio, int(ok.sum())))
    print("MEASURED detune_est_model_ln_err=%.3g (bound %.3g)" % (ln_err.max(), ln_bound))
    print("MEASURED detune_est_model_fit_err_lsb=%.3f,%.3f,%.3f (w_half_t, dw_start, dw_slope; bound 0.5)"
          % tuple(rec_err))
    verdict = "PASS" if fails == 0 and len(records) >= 20 else "FAIL"
    print("RESULT %s unit_detune_est_dp: %d samples, %d records, %d failures"
          % (verdict, len(samples), len(records), fails))
    return 0 if verdict == "PASS" else 1


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))
