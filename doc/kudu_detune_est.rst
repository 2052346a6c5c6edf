=================================================================
kudu_detune_est: detuning and half-bandwidth from the field decay
=================================================================

.. contents::
   :depth: 2

1. Overview
===========

``kudu_detune_est`` watches the per-sample monitor stream of ``kudu_llrf``
and estimates, from the free decay of the cavity field, the two quantities of
the continuous-cavity solution of *Superconducting cavity driving with FPGA
controller*, section 3, Eq. (9): \|v_k\| = \|v_0\|·exp(−ω½kT) and
φ_k = φ_(k-1) + Δω_kT.

Per sample (every accepted monitor sample, in any phase):

- Δω_kT = arg(v_k·conj(v_(k−L))) / L, L = 1 (the default, Eq. (9) as
  written) or L = 2 (section 11.2 shows why), E format;
- ℓ_k = ln \|v_k\|², the log-magnitude, unsigned, LSB 2^-26;
- a mask flag: no predecessor, or \|v\|² below the active threshold.

Per pulse (at the pulse's last sample), from the unmasked decay samples in the
active fit window, exact integer least-squares sums and one solve:

- ω½T, the negative half slope of the least-squares line through ℓ_k;
- Δω·T at the start of the decay, the least-squares line through Δω_kT
  evaluated at the first decay sample;
- the fitted detuning slope per sample;

delivered as one result record with a ``done_o`` strobe.

The block is usable alone: it meets ``kudu_llrf`` only at pins and imports
nothing from ``kudu_pkg``. One clock (``clk_i``, 500 MHz), one active-low
asynchronous reset (``rst_ni``).

::

   mon_v_i_i ─┐    ┌────────────────────────┐ P_k = |v_k|²      ┌──────────────────────┐
   mon_v_q_i ─┴───►│ products (2 × kudu_mul)├──────────┬──────►│ hyperbolic vectoring ├─ ℓ_k ─┐
                   │ |v_k|², v_k·conj(v_k-L)│          │ norm. │ ln P (iterative)     │       │
     history ─────►│                        ├─ w_k ─┐  │       └──────────────────────┘       │
   (v, P of the    └────────────────────────┘       │  │       ┌──────────────────────┐       │
    last two)                                       └──┼──────►│ circular vectoring   ├─ Δω ──┤
                                                       │       │ arg w (iterative)    │       │
   mon_valid_i, mon_index_i,  ┌──────────────────┐     │       └──────────────────────┘       ▼
   mon_phase_i, mon_first_i, ►│ accept, restart, ├─────┴─ mask ──►┌────────────────────────────┐
   mon_last_i                 │ window, chain    ├───── j, fit ──►│ sums: n, Σj, Σj², Σℓ, Σjℓ, │
                              └──────────────────┘                │ ΣΔω, ΣjΔω (exact)          │
   cfg_i ──► active set (swap at boundary_i, once after reset)    └────────────┬───────────────┘
                                                                      snapshot │ last sample
   est_*_o ◄── per-sample outputs (c0 + 96)                      ┌─────────────▼──────────────┐
                                                                 │ solve: determinants,       │
   done_o, result_o ◄────────────────────────────────────────────┤ three rounded divisions    │
                                                                 └────────────────────────────┘

2. Parameters
=============

===============  =======  ===============  =================================================
parameter        default  legal range      notes
===============  =======  ===============  =================================================
``DATA_W``       18       18               monitor component width; checked against
                                           ``kudu_detune_est_pkg::DataW`` at elaboration
``MAX_SAMPLES``  4096     16 … 4096        fit window limit: only decay offsets
                                           j < ``MAX_SAMPLES`` are fitted; the sum widths
                                           of section 5 are derived for 4096 and hold for
                                           every legal value
===============  =======  ===============  =================================================

Package constants (``kudu_detune_est_pkg``): ``DataW`` = 18, ``MagW`` = 36,
``ProdW`` = 37, ``IndexW`` = 16, ``AngW`` = 32, ``LnW`` = 31, ``CordW`` = 42,
``CordFrac`` = 38, ``CordSteps`` = 36, ``CordGuard`` = 4, ``LeadW`` = 6,
``JW`` = 12, ``CountW`` = 13, ``CounterW`` = 16, ``EstLatency`` = 96,
``MinSpacing`` = 100, ``DoneLatency`` = 600, ``MaxWindow`` = 4096, the sum
widths ``SumJW`` … ``SumJDW`` of section 5, the monitor codes ``MonNone`` and
``MonDecay``, and the tables ``AtanTab``, ``HypShift``, ``AtanhTab``,
``Ln2Q38`` of section 6.

3. Ports
========

==================  ===  ==============  ==========================================================
port                dir  width           meaning
==================  ===  ==============  ==========================================================
``clk_i``           in   1               clock, 500 MHz
``rst_ni``          in   1               reset, active low: asserted asynchronously, released
                                         synchronously to ``clk_i``
``cfg_i``           in   ``cfg_t``       shadow configuration (section 4), taken at a swap
``boundary_i``      in   1               pulse-boundary strobe (one cycle): swap the active set;
                                         the next accepted sample starts a pulse
``mon_valid_i``     in   1               one cycle per monitor sample (``kudu_llrf`` mon_valid_o)
``mon_v_i_i``       in   18 signed       v_k, I, Q1.17, taken with ``mon_valid_i``
``mon_v_q_i``       in   18 signed       v_k, Q
``mon_index_i``     in   16              sample index k
``mon_phase_i``     in   2               1 fill, 2 flattop, 3 decay (0: none)
``mon_first_i``     in   1               k = 0: this sample starts a pulse
``mon_last_i``      in   1               the pulse's last sample: solve after it
``est_valid_o``     out  1               one cycle, ``EstLatency`` = 96 cycles after the
                                         sample's ``mon_valid_i``
``est_index_o``     out  16              k of that sample
``est_phase_o``     out  2               its ``mon_phase_i``
``est_j_o``         out  16              decay offset j (section 6.5); 0 outside decay
``est_dw_o``        out  32 signed       Δω_kT, E format (section 6.3); 0 without predecessor
``est_ln_o``        out  31              ℓ_k = ln \|v_k\|², LSB 2^-26 (section 6.4)
``est_mag_sq_o``    out  36              P_k = \|v_k\|², LSB 2^-34
``est_masked_o``    out  1               masked: no predecessor or below threshold (6.2)
``est_sat_o``       out  1               the angle was clipped to the E-format range
``est_fit_o``       out  1               the sample entered the fit sums
``done_o``          out  1               one cycle: ``result_o`` holds a new record from this
                                         cycle, ``DoneLatency`` = 600 cycles after the last
                                         sample's ``mon_valid_i``
``result_o``        out  ``res_t``       the last record (section 7); changes only with
                                         ``done_o``; all zero after reset
``drop_count_o``    out  16              samples dropped for spacing since reset (saturating)
``lost_count_o``    out  16              pulses not solved (solver busy) since reset (saturating)
``cfg_active_o``    out  ``cfg_t``       the active configuration set
==================  ===  ==============  ==========================================================

All inputs but ``rst_ni``'s assertion are synchronous to ``clk_i``. The monitor inputs are read only in
the cycle of ``mon_valid_i``; ``mon_u_*_o`` of ``kudu_llrf`` is not needed
(decay has u = 0). Every output comes from a flop. The per-sample outputs hold
between ``est_valid_o`` strobes.

Integration: ``boundary_i`` is the rising edge of ``kudu_llrf``'s ``busy_o``;
the monitor inputs are ``kudu_llrf``'s ``mon_*_o`` pins.

4. Configuration struct ``kudu_detune_est_pkg::cfg_t``
======================================================

One packed struct, 69 bits, listed from the most significant field down:

===============  ====  ==============  ===============================================================
field            bits  format          meaning
===============  ====  ==============  ===============================================================
``mag_min_sq``   36    unsigned,       threshold θ_m: a sample k is masked when
                       LSB 2^-34       P_k < max(θ_m, 1) or P_(k−L) < max(θ_m, 1)
``fit_skip``     16    unsigned        decay samples j < ``fit_skip`` are not fitted
``fit_len``      16    unsigned        fit window length: j − ``fit_skip`` < ``fit_len``;
                                       0 = up to the end of the decay
``lag2``         1                     0: L = 1, Δω_kT = arg(v_k·conj(v_(k−1)));
                                       1: L = 2, Δω_kT = arg(v_k·conj(v_(k−2))) / 2
===============  ====  ==============  ===============================================================

To mask below an amplitude A (a fraction of full scale), program
θ_m = round(A²·2^34): 1/16 of full scale is 2^26 = 67,108,864.
With ``kudu_llrf`` the first clean decay sample is j = 2 for L = 1 and j = 3
for L = 2 (section 11.1): program ``fit_skip`` at least that.

Double buffer. ``cfg_i`` is the shadow set; the host may change it at any
time. The active set (``cfg_active_o``) is loaded from ``cfg_i`` in the cycle
of ``boundary_i`` (visible from the next cycle) and once in the first clock
cycle after reset (all zero in that cycle, the loaded set visible from the
next: a sample in the first cycle after the release runs on the zero set); it
changes at no other time. An accepted sample takes the
active set of its ``mon_valid_i`` cycle c0 and keeps it through its whole
processing, so a swap never mixes two sets within one sample, and with the
boundary tied to ``busy_o`` never within one pulse.

5. Number formats
=================

Every rounding is round half up, ``round(x, s) = floor((x + 2^(s−1)) / 2^s)``
on the exact integer; ``>>>`` is an arithmetic shift right (floor);
``sat_32`` clamps to [−2^31, 2^31 − 1] and flags the clamp. All sums are exact:
nothing wraps.

=======================  =====================  =============================================
quantity                 format                 range, notes
=======================  =====================  =============================================
v components             signed 18, Q1.17       as on the monitor port
P_k = vI² + vQ²          unsigned 36,           [0, 2^35], exact
                         LSB 2^-34
w_k = v_k·conj(v_(k−L))  signed 37 per          w_re = vI·pI + vQ·pQ, w_im = vQ·pI − vI·pQ
                         component, LSB 2^-34   (p = v_(k−L)); \|w\| ≤ 2^35
CORDIC x, y, z           signed 42 (CordW)      z in Q4.38 (LSB 2^-38)
Δω_kT                    E format: signed 32,   [−2^-3, 2^-3)
                         LSB 2^-34
ℓ_k = ln P_k             unsigned 31,           ln of the integer P_k: [0, ln 2^35 = 24.26];
                         LSB 2^-26              ln \|v\|² = ℓ − 34·ln 2
decay offset j           unsigned 16            window samples have j < 4096: 12 bits
ω½T (result)             E format               negative half slope of ℓ
Δω·T at start (result)   E format               line value at j = 0
detuning slope (result)  signed 32, LSB 2^-46   per sample, as the descriptor's slopes
=======================  =====================  =============================================

Fit sums over the fitted samples of one pulse (n ≤ 4096, j ≤ 4095,
0 ≤ ℓ < 2^31, −2^31 ≤ Δω < 2^31 in LSB):

=========  =========================  =====  ===================================================
sum        definition                 bits   bound
=========  =========================  =====  ===================================================
n          count                      13     ≤ 4096
S_j        Σ j                        23     ≤ 4095·4096/2 = 8,386,560 < 2^23
S_jj       Σ j²                       35     ≤ 4095·4096·8191/6 = 22,898,104,320 < 2^35
S_l        Σ ℓ                        43     < 4096·1.6281·10⁹ < 2^43 (unsigned)
S_jl       Σ j·ℓ                      54     < 8,386,560·1.6281·10⁹ < 2^54 (unsigned)
S_d        Σ Δω                       44     [−2^43, 2^43) (signed)
S_jd       Σ j·Δω                     55     \|S_jd\| ≤ 2^31·8,386,560 < 2^54 (signed)
=========  =========================  =====  ===================================================

Derived at the solve (exact, signed; a model holds them in 128-bit integers):

==================================  ========================================================
quantity                            bound
==================================  ========================================================
D  = n·S_jj − S_j²                  0 ≤ D < 2^48; D > 0 when n ≥ 2 (the j are distinct)
N_l = n·S_jl − S_j·S_l              \|N_l\| < 2^67
N_d = n·S_jd − S_j·S_d              \|N_d\| < 2^68
N_b = S_jj·S_d − S_j·S_jd           \|N_b\| < 2^79
==================================  ========================================================

Rounded division: for an integer p and D > 0,
``rdiv(p, D) = floor((2p + D) / (2D))`` (round half up of p/D, floor towards
−∞ for negative values).

6. Per-sample behaviour
=======================

6.1 Acceptance, pulse start and predecessors
--------------------------------------------

A ``mon_valid_i`` in cycle t is *accepted* when no sample was accepted since
reset or the last accepted one was in a cycle ≤ t − ``MinSpacing``
(100 cycles). Otherwise it is *dropped*: ``drop_count_o`` counts it
(saturating at 65535) and it has no other effect (no output, no history, no
restart). ``kudu_llrf`` gives one sample per ``SAMPLE_DIV`` ≥ 128 cycles, so
it never drops one. In what follows "sample" means an accepted sample; c0 is
its ``mon_valid_i`` cycle.

For sample k:

- pulse_start_k = ``mon_first_i``, or the first sample after reset, or a
  ``boundary_i`` in a cycle t with c0_(k−1) ≤ t < c0_k (a boundary in the
  cycle of a sample counts for the next one).
- restart_k = pulse_start_k, or ``mon_index_i`` ≠ (index of sample k−1 + 1)
  mod 2^16 (a lost sample).
- chain_k = restart_k ? 0 : min(chain_(k−1) + 1, 2); has_pred_k = chain_k ≥ L,
  with L from the sample's active set.
- The history holds v and P of the last two samples, whatever their chain;
  v_(k−L), P_(k−L) are those of the sample L before. After reset the history
  is zero.

6.2 Products and mask
---------------------

Exact: P_k = vI² + vQ²; with p = v_(k−L): w_re = vI·pI + vQ·pQ,
w_im = vQ·pI − vI·pQ.

masked_k = not has_pred_k, or P_k < max(θ_m, 1), or P_(k−L) < max(θ_m, 1).

6.3 Angle: circular vectoring
-----------------------------

If not has_pred_k: Δω_k = 0, sat_k = 0.

Else, if w_re < 0 (the angle is beyond ±π/2, far outside the E-format
range): Δω_k = (w_im ≥ 0) ? 2^31 − 1 : −2^31 and sat_k = 1.

Else 36 shift-and-add steps on 42-bit integers: x = w_re·2^4, y = w_im·2^4,
z = 0; for s = 0 … 35 (shift i = s), with x and y on the right both the values
before the step:

- y < 0: x ← x − (y >>> i), y ← y + (x >>> i), z ← z − ``AtanTab[s]``
- y ≥ 0: x ← x + (y >>> i), y ← y − (x >>> i), z ← z + ``AtanTab[s]``

then Δω_k = sat_32(round(z, 4)) for L = 1, sat_32(round(z, 5)) for L = 2;
sat_k = the clamp flag. ``AtanTab[s]`` = round(atan(2^-s)·2^38). The steps
converge for \|arg w\| ≤ Σ atan(2^-s) = 1.7433 rad > π/2. x grows by at most
K_c = 1.64676 to below 2^40, so 42 bits never wrap.

A masked sample still gets its Δω_k (and ℓ_k) on the outputs, but is not
fitted.

6.4 Log-magnitude: hyperbolic vectoring
---------------------------------------

If P_k = 0: ℓ_k = 0. Else, with e = floor(log2 P_k) (0 … 35) and
M = P_k·2^(38−e) (exact; M/2^38 = m ∈ [1, 2)): x = M + 2^38, y = M − 2^38,
z = 0; for s = 0 … 35 with shift i = ``HypShift[s]`` = 2, 3, 4, 4, 5, …, 13,
13, 14, …, 35 (4 and 13 repeat, as hyperbolic convergence requires):

- y < 0: x ← x + (y >>> i), y ← y + (x >>> i), z ← z − ``AtanhTab[s]``
- y ≥ 0: x ← x − (y >>> i), y ← y − (x >>> i), z ← z + ``AtanhTab[s]``

z ends at atanh((m − 1)/(m + 1)) = ½·ln m, so

  ℓ_k = max(0, round(2·z + e·``Ln2Q38``, 12))

with ``AtanhTab[s]`` = round(atanh(2^-i)·2^38) and ``Ln2Q38`` =
round(ln 2·2^38) = 190,530,846,196. The target ½·ln m < 0.3466 lies inside the
steps' reach Σ atanh = 0.5689.

Tables. Every table entry is the formula evaluated exactly and rounded half
up; IEEE double precision rounds every one of them the same way (no value lies
within 0.04 LSB of a tie), so a model may compute them with ``atan``,
``atanh`` and ``log`` of the C library. The first entries, for a check:
``AtanTab`` = 215,888,603,272, 127,446,484,322, 67,339,222,166, …, 8;
``AtanhTab`` = 70,207,339,137, 34,540,392,015, 17,202,291,381, 17,202,291,381,
…, 8.

6.5 Decay offset and fit window
-------------------------------

At a pulse-start sample the decay base is cleared. The first sample with
``mon_phase_i`` = 3 after that sets the base to its index; for every decay
sample j = (index − base) mod 2^16 (j = 0 at the first decay sample, and a lost
sample leaves a gap in j, not a shift). Outside decay ``est_j_o`` = 0.

in_window_k = phase 3, j ≥ ``fit_skip``, (``fit_len`` = 0 or
j − ``fit_skip`` < ``fit_len``), and j < ``MAX_SAMPLES``.

fit_k = in_window_k and not masked_k and not sat_k.

6.6 Commit
----------

Sample k commits in cycle c0 + ``EstLatency`` (96): ``est_valid_o`` is high
with its outputs and the sums and counts become

  sums ← (pulse_start_k ? 0 : sums) + (fit_k ? (1, j, j², ℓ, j·ℓ, Δω, j·Δω) : 0)

  n_masked ← (pulse_start_k ? 0 : n_masked) + (in_window_k and masked_k)

  n_sat ← (pulse_start_k ? 0 : n_sat) + (in_window_k and not masked_k and sat_k)

If ``mon_last_i`` was set with sample k, the solve starts from the sums after
this commit (section 7).

7. Per-pulse solve and result record
====================================

At the commit of a last sample, if the solver is idle it takes a snapshot of
the sums and counts and ``done_o`` rises ``DoneLatency`` = 600 cycles after
that sample's c0, with the new record on ``result_o`` in the same cycle. The
solver is busy from the snapshot through the ``done_o`` cycle; a last sample
committing while it is busy is not solved and ``lost_count_o`` counts it
(saturating). The sums are never disturbed by the solve: the next pulse
accumulates while the last one is solved.

With n ≥ 2 (``fit_ok`` = 1):

=================  =================================================  =====================
field              value                                              clamp flag
=================  =================================================  =====================
``w_half_t``       sat_32(rdiv(−N_l·2^7, D))                          ``wh_sat``
``dw_start``       sat_32(rdiv(N_b, D))                               ``start_sat``
``dw_slope``       sat_32(rdiv(N_d·2^12, D))                          ``slope_sat``
=================  =================================================  =====================

(ℓ has LSB 2^-26 and ω½T is minus half its slope, so the E-format value is
−N_l·2^8/(2D); Δω has the E format's LSB and the slope's format has 2^12
times finer LSB.) With n < 2, ``fit_ok`` = 0 and the three values and their
flags are 0. An aborted pulse has no last sample and no record.

``res_t``, one packed struct of 393 bits, from the most significant field down:

===============  ====  =======================================================
field            bits  meaning
===============  ====  =======================================================
``fit_ok``       1     n ≥ 2: the three estimates are valid
``wh_sat``       1     ω½T clamped
``start_sat``    1     start detuning clamped
``slope_sat``    1     slope clamped
``n_fit``        13    n, fitted samples
``n_masked``     13    window samples masked (6.6)
``n_sat``        13    window samples, unmasked, with a clipped angle
``w_half_t``     32    ω½T estimate, E format
``dw_start``     32    Δω·T at j = 0, E format
``dw_slope``     32    detuning slope per sample, LSB 2^-46
``sum_j``        23    S_j
``sum_jj``       35    S_jj
``sum_l``        43    S_l
``sum_jl``       54    S_jl
``sum_d``        44    S_d, signed
``sum_jd``       55    S_jd, signed
===============  ====  =======================================================

8. Pipeline and latency
=======================

c0 is the sample's ``mon_valid_i`` cycle. Two ``kudu_mul`` (18×18, one half
product per stage, then the add) are used three times per sample for P and w,
and once more for the two j·(ℓ, Δω) products, each split into a signed upper
and an unsigned lower 16-bit half; every other stage holds one add of at most
42 bits. The sums above 32 bits add in two halves with a registered carry.

==========  =================================================================================
cycles      stage
==========  =================================================================================
c0          accept, pulse start, restart, chain, window; v, index, phase and the active set
            registered
c1–c6       operand registers and products: vI², vQ²; vI·pI, vQ·pQ; vQ·pI, vI·pQ
c5–c7       P_k, w_re, w_im; threshold compares; leading-one position e and the shift of P
c8–c81      both vectoring runs side by side, each step a shift cycle and an add cycle
c82–c84     roundings: Δω_k and its clamp, ℓ_k
c83–c93     j², j·ℓ and j·Δω on one ``kudu_mul`` (five issues), split adds into the sums
c96         commit: ``est_valid_o``, outputs and sums (section 6.6)
==========  =================================================================================

The latencies are fixed: ``est_valid_o`` exactly c0 + 96 (``EstLatency``),
``done_o`` exactly c0 + 600 of the last sample (``DoneLatency``). The cycles
between c0 and c96 are the RTL's schedule, given for orientation; only the
two fixed latencies and ``MinSpacing`` are the contract.

The solver (between c96 and c600 of the last sample) forms D, N_l, N_d, N_b
with one time-shared ``kudu_mul`` on 17-bit limbs (44 limb products in a
fixed program) into a 42-bit column accumulator, then the three rounded
quotients by restoring division on the magnitude, one quotient bit per two
cycles (each compare a 25-bit subtract, then the upper 25 bits with the
borrow), with the clamp decided from the numerator's top part before the first
bit. A negative numerator divides its bitwise complement
(floor(p/D) = −1 − floor(~p/D)), so no wide negation is needed.

Why iterative CORDIC. A sample comes at most every 100 cycles (``kudu_llrf``:
every ``SAMPLE_DIV`` ≥ 128 cycles). An unrolled pipeline of 36 steps would
hold 36 × 3 × 42 = 4,536 flops per run and accept a sample every cycle, a
hundredfold more throughput than the stream has. The iterative engine holds
one step's registers (about 260 flops per run) and a shifter, and its 74
cycles fit the spacing; the fixed latency is the same either way. ``kudu_llrf``'s
pole unit makes the same choice for its per-sample rotation.

9. Counters, flags and reset
============================

- ``drop_count_o``, ``lost_count_o``: 16 bits, saturating, cleared only by
  reset.
- Reset in operation clears the history, the chain, the decay base, the sums,
  the solver (a solve in progress is lost without a count), the record
  (all zero), the counters and every pipeline valid; the active set is
  reloaded from ``cfg_i`` in the first cycle after reset, and the first
  sample after reset is a pulse start.

10. Unit interfaces
===================

::

  kudu_detune_est_cordic #(HYPERBOLIC)          iterative vectoring, section 6.3 / 6.4
    in  clk_i, rst_ni
    in  start_i, x_i[42], y_i[42]               start a run (z starts at 0)
    out done_o, z_o[42]                         done_o one cycle, exactly 73 cycles after
                                                start_i; z_o held until the next done_o

  kudu_detune_est_front                         products, |v|², w, normalisation
    in  clk_i, rst_ni
    in  start_i, v_re_i[18], v_im_i[18],        start_i in c1; operands held c1 .. c3
        p_re_i[18], p_im_i[18]
    out done_o, mag_sq_o[36], w_re_o[37],       done_o in c8 (7 cycles after start_i);
        w_im_o[37], lead_o[6],                  lead = floor(log2 P), hyp_x = M + 2^38,
        hyp_x_o[42], hyp_y_o[42]                hyp_y = M − 2^38 (section 6.4)

  kudu_detune_est_acc #(WIDTH, LO_W)            exact sum in two halves, registered carry
    in  clk_i, rst_ni, clear_i, add_i, op_i[WIDTH]
    out sum_o[WIDTH]                            two cycles after add_i; adds back to back

  kudu_detune_est_sums                          j products and exact accumulators
    in  clk_i, rst_ni
    in  add_i, clear_i, take_i, masked_i,       one sample; clear_i empties the sums first
        sat_i, j_i[12], ln_i[31], dw_i[32]
    out sums_o (sums_t)                         settled 10 cycles after add_i

  kudu_detune_est_div #(NUM_W, DEN_W, QUO_W)    sat(floor((2 num + den) / (2 den)))
    in  clk_i, rst_ni, start_i, num_i, den_i
    out busy_o, done_o, quo_o, sat_o            done_o 70 cycles after start_i (4 on overflow)

  kudu_detune_est_solve                         determinants and rounded quotients
    in  clk_i, rst_ni
    in  start_i, sums_i (sums_t)                snapshot at start_i
    out busy_o, done_o, fit_ok_o, w_half_t_o[32], dw_start_o[32], dw_slope_o[32],
        wh_sat_o, start_sat_o, slope_sat_o      done_o before the top publishes the
                                                record (asserted)

The top ``kudu_detune_est`` holds the active set, acceptance, restart, chain,
history, window, the fixed-latency output register stage and the record, and
pads the solver's result to ``DoneLatency``.

11. Accuracy
============

Symbols: a = ω½T and d = Δω·T (real, radians per sample), \|y\| an amplitude
as a fraction of full scale, L the lag.

11.1 What the monitor stream carries
------------------------------------

With ``kudu_llrf``'s emulator, C = 1 and the exact pole, v_k on the monitor is
its detector output: a two-sample I/Q detector (``kudu_llrf`` specification,
6.2) whose I and Q come from two successive emulator outputs, so consecutive
v_k share one component. The first decay sample's v still holds two flattop
outputs and the second one, so arg(v_k·conj(v_(k−1))) follows the free decay
from j = 2 on (j = 3 for L = 2), and ℓ_k from j = 1 on.

Behind ``kudu_vsum`` (the eight-cavity sum detects each probe before it
calibrates and re-modulates the sum) v_k depends on three successive cavity
outputs, so every first clean sample comes one later: j = L + 2. Program
``fit_skip`` = L + 2 there (``system_bench``). The per-sample bound of 11.2
assumes a field rounded once; through the sum the field error is the sum's
(about 4 LSB in ``system_bench``), and the bound scales with it.

In the free decay (u = 0, detuning held, so d is constant) the interleave
makes arg(v_k·conj(v_(k−1))) alternate about d by ±(a·sin 2θ_k − d·cos 2θ_k)
to first order (θ_k the field's phase): its amplitude reaches
\|e^(a − id) − 1\| ≈ √(a² + d²), a property of the input, not of this block.
Over two samples the alternation cancels: arg(v_k·conj(v_(k−2))) / 2 differs
from d only at second order. Evaluated in double precision over a ∈ [0, 2^-3),
\|d\| < 2^-3 and every phase (a grid of 2,000 cases):

  L = 1:  \|Δω − d\| ≤ 1.0007·√(a² + d²);   L = 2:  \|Δω − d\| ≤ 1.083·\|d\|·√(a² + d²)

The bounds below use 1.001 and 1.09.

11.2 Per-sample bound
---------------------

For a sample with both amplitudes \|y_k\|, \|y_(k−L)\| above the threshold,
in a free decay from j = 2 (L = 1) or j = 3 (L = 2):

  \|Δω_k·2^-34 − d\| ≤ B_mix + B_q + B_c

- B_mix = 1.001·√(a² + d²) for L = 1, 1.09·\|d\|·√(a² + d²) for L = 2;
- B_q = 1.01·2^-17.5·(1/\|y_k\| + 1/\|y_(k−L)\|) / L: each component of v is a
  rounded emulator output (±2^-18), so each v is within 2^-17.5 of its exact
  value;
- B_c = 2^-32 / (\|y_k\|·\|y_(k−L)\|) / L + 2^-32: the vectoring (36 floor
  shifts of at most one LSB of 2^-38 relative scale, the residual angle
  atan(2^-35), the table roundings, the output rounding 2^-35) and the exact
  pole's per-sample phase error (below 2^-31 plus the state rounding, ``kudu_llrf``
  specification, 6.7).

Example, TESLA (a = 1.3635·10⁻³, 23,423,913 LSB), d = 2π·300 Hz·1 µs =
1.885·10⁻³, both amplitudes at 1/16 of full scale: L = 1: B = 2.33·10⁻³ rad;
L = 2: B = 4.8·10⁻⁶ + 1.3·10⁻⁴ + 2^-25 ≈ 1.4·10⁻⁴ rad. At 0.9 of full scale,
L = 2: 4.8·10⁻⁶ + 6.2·10⁻⁶ ≈ 1.1·10⁻⁵ rad. L = 2 is the setting that measures
detuning per sample; L = 1 is Eq. (9) as written and carries the detector's
alternation.

Computation alone (against arg w / L and ln P evaluated in double precision
on the block's own inputs): \|Δω_k·2^-34 − arg(w)/L\| ≤ B_c − 2^-33, and
\|ℓ_k·2^-26 − ln P_k\| ≤ 2^-27 + 2^-31.

11.3 Fit
--------

The sums are exact and the solve is the exact rational least-squares solution
rounded once (±½ LSB of each result). For per-sample values within ±B of a
line, the fitted value at j = 0 is within Λ0·B and the slope within Λ1·B per
sample, with the Lebesgue constants of the fitted set,
Λ0 = Σ_k \|S_jj − S_j·j_k\| / D and Λ1 = Σ_k \|n·j_k − S_j\| / D. For a
contiguous window j ∈ [3, 1953): Λ0 = 1.670, Λ1 = 1.54·10⁻³ ≈ 3/n.

ω½T: ℓ_k follows the line ln(\|y_0\|²) − 2a·j up to the rounding of v
(±2.02·2^-17.5/\|y_k\| in ln \|y\|²), the ℓ rounding (2^-27) and the
interleave, which ripples \|y\|² by ±(a·cos 2θ + d·sin 2θ) alternating and by
sin²d·cos 2θ slowly. The alternating part hardly moves a line over many
samples; evaluated in double precision for TESLA, a decay from 0.9 of full
scale fitted from j = 3 down to 1/16 of full scale (n ≈ 1,950), the
interleave's systematic error in a is at most 7.9·10⁻⁷·a at 0 Hz,
2.5·10⁻⁶·a at ±300 Hz, 3.3·10⁻⁵·a at 2 kHz, 1.8·10⁻⁴·a at 5 kHz and
1.7·10⁻³·a at 19.8 kHz. The rounding term adds at most
½·Λ1·2.02·2^-17.5·16 = 1.4·10⁻⁷, 1.0·10⁻⁴·a. So the requirement, ω½T within
0.1 % of the programmed value for a decay from near full scale, holds for
\|Δf\| ≤ 5 kHz with margin (worst 2.9·10⁻⁴·a) and fails near the range's ends
(19 kHz), where the interleave dominates.

Start detuning and slope: within Λ0·B and Λ1·B of the programmed (held, so
slope 0) detuning, with B the per-sample bound of 11.2 at the lowest fitted
amplitude, plus ½ LSB. With L = 1 this bound is loose (B is the alternation);
the alternation cancels pairwise in the sums, and the double-precision fit of
the same samples is the sharper reference.

12. Verification
================

Tests are written from this specification alone, never from the RTL; the
bit-true model decides every expected value:

========================  ======================================================================
run                       what it shows
========================  ======================================================================
``unit_detune_est``       against the bit-true model, sample for sample and record for record:
                          angle wrap (v phases across ±π) and all four quadrants of w, w_re < 0
                          clamps, Δω at both ends of the E range (±2^-3) and just inside,
                          near-zero magnitudes, P = 0, masking at the threshold exactly
                          (P = θ_m − 1, θ_m), both lags, window skip and length corners, lost
                          samples (index jumps), dropped samples (spacing 99 and 100),
                          a solver overrun, settings swap at the boundary with a sample in
                          flight, reset in operation, random streams; the latencies, printed as
                          ``MEASURED detune_est_latency_cycles`` and
                          ``MEASURED detune_est_done_cycles``; a full-length window at full
                          scale for the sum widths
``bench_detune_est``      with ``kudu_llrf`` (exact pole, emulator, no noise) through its monitor
                          port: a decay from near full scale at several detunings; every sample
                          above 1/16 of full scale within the bound of 11.2, ω½T within 0.1 %,
                          start and slope within 11.3; the models chained like the RTL
                          (``kudu_llrf`` model → this block's model) and compared block by
                          block; a NumPy double-precision reference of section 11.2's
                          computation and of the fit checks the bit-true model
========================  ======================================================================

Figures of these runs on this RTL (``make run-unit_detune_est
run-unit_detune_est_dp run-bench_detune_est``):

=======================  ===============================================================
run                      figures
=======================  ===============================================================
``unit_detune_est``      latency 96 cycles and done latency 600 cycles, every sample
                         and record
``unit_detune_est_dp``   the model against double precision: angle error at most 0.18
                         of B_c, ln error 7.6·10⁻⁹ (bound 7.9·10⁻⁹), fits within 0.5 LSB
``bench_detune_est``     Δω per sample at most 0.996 of the bound of 11.2 over 9,777
                         decay samples above 1/16 of full scale (closest: L = 1 at
                         +300 Hz; worst 165 Hz for L = 2 at +5 kHz, 381 Hz for L = 1,
                         the alternation); ω½T within 1.4·10⁻⁴ of the programmed value
                         at 0, +300, −2,000 and +5,000 Hz (target 10⁻³); start and
                         slope at most 0.007 of the bounds of 11.3
=======================  ===============================================================

13. Implementation
==================

``make synth-kudu_detune_est``: the stock OpenROAD flow on ASAP7 with
``flow/kudu_detune_est/config.mk`` and ``constraint.sdc`` (2,000 ps clock;
every port has ``-max`` 400 ps, inputs ``-min`` 0, outputs ``-min`` −30 ps),
run outside the repository through clock-tree synthesis and its hold repair,
and timed on placement-estimated wires at the WC (slow) and BC (fast)
corners:

=====================  ==========================================================
figure                 value after clock-tree synthesis and hold repair
=====================  ==========================================================
standard cells         40,237 (2,202 of them hold buffers; 35,554 after synthesis)
cell area              5,069.7 µm² at 43 % utilization (4,713.7 µm² after synthesis)
worst setup slack      +129.5 ps (WC; the circular run's add stage, a 42-bit add)
worst hold slack       +0.02 ps (BC; input port ``cfg_i[19]`` into ``cfg_active_o``)
=====================  ==========================================================

The widest stage holds one 42-bit add behind flops. The setup path starts at
the circular run's direction flop and ends in its angle register ``z_q``, a
data path of 1.86 ns. The hold repair pads the port paths only to zero
margin, so the worst hold sits just above zero. The other corners, from
OpenSTA on the clock-tree database, are setup +1,110 ps at BC and hold
+67 ps at WC. Output ports hold by at least 217 ps. Routing was not run.

