================================================
kudu_interlock: quench and field-limit interlock
================================================

.. contents::
   :depth: 2

1. Overview
===========

``kudu_interlock`` watches the per-sample monitor stream of ``kudu_llrf``
(measured field v_k, drive u_k, sample index, pulse phase) and drives
``kudu_llrf``'s ``interlock_i``. It trips on four causes:

==========  =====================================================================
cause       condition, per sample, held for a run of consecutive samples
==========  =====================================================================
field       \|v_k\|² ≥ ``field_lim_sq``, for ``field_count`` samples
drive       \|u_k\|² ≥ ``drive_lim_sq``, for ``drive_count`` samples
decay       in decay: \|v_k\|² / \|v_(k-1)\|² < ``decay_ratio``, for ``decay_count``
            samples (collapse of the loaded Q: the field decays faster than it should)
fall        in fill or flattop: \|v_k\|² / \|v_(k-1)\|² < ``fall_ratio`` while
            \|u_k\|² ≥ ``fall_drive_sq``, for ``fall_count`` samples (the field falls
            although the drive is on)
==========  =====================================================================

Ratios are compared by cross-multiplication, never divided. A trip is latched
with its cause and the index of the sample that completed the run, and holds
``trip_o`` high across pulses until ``clear_i`` releases it once the cause's
condition has gone (section 8). The trip output rises exactly 4 cycles after
the ``mon_valid_i`` of the sample that completes the run.

The block is usable alone: it meets ``kudu_llrf`` only at pins and imports
nothing from ``kudu_pkg``. One clock (``clk_i``, 500 MHz), one active-low
asynchronous reset (``rst_ni``).

::

                     cfg_i (shadow)            boundary_i
                        │                          │
                        ▼                          ▼
                 ┌──────────────┐  active set  (swap at boundary_i
                 │ active cfg   ├──────────┬──  and once after reset)
                 └──────────────┘          │
   mon_u_i_i ─┐  ┌──────────────────────┐  │
   mon_u_q_i ─┴─►│ kudu_interlock_square├──┼── |u|² ─────────────────┐
                 └──────────────────────┘  │                         │
   mon_v_i_i ─┐  ┌──────────────────────┐  │                         ▼
   mon_v_q_i ─┴─►│ kudu_interlock_square├──┼── |v|² ──┬──►┌──────────────────────┐
                 └──────────────────────┘  │          │   │ kudu_interlock_trip  ├──► trip_o ──► kudu_llrf
                                           │          │   │ hits, run counters,  ├──► trip_cause_o
                            ┌──────────────▼───────┐  │   │ trip latch, quiet    ├──► trip_index_o
                            │ kudu_interlock_ratio ├◄─┤   │ timer, clear         ├──► trip_count_o
                            │  ×2 (decay, fall)    ├──┼──►│                      ├──► gone_o
                            └──────────────────────┘  │   └──────────▲───────────┘
   mon_valid_i, mon_first_i,   ┌──────────────────┐   │              │
   mon_index_i, mon_phase_i ──►│ restart, spacing ├───┴─ c1..c3 ─────┘◄── clear_i
                               └──────────────────┘     pipeline

2. Parameters
=============

==========  =======  ===========  ==============================================
parameter   default  legal range  notes
==========  =======  ===========  ==============================================
``DATA_W``  18       18           width of the monitor's u and v components;
                                  checked against ``kudu_interlock_pkg::DataW``
                                  at elaboration (the configuration struct's
                                  widths follow from it)
==========  =======  ===========  ==============================================

Package constants (``kudu_interlock_pkg``): ``DataW`` = 18, ``MagW`` = 36 (a
squared magnitude), ``RatioW`` = 18, ``CountW`` = 8, ``QuietW`` = 24,
``IndexW`` = 16, ``TripLatency`` = 4, ``RatioSpacing`` = 3.

3. Ports
========

================  ===  ==============  ==========================================================
port              dir  width           meaning
================  ===  ==============  ==========================================================
``clk_i``         in   1               clock, 500 MHz
``rst_ni``        in   1               reset, active low: asserted asynchronously, released
                                       synchronously to ``clk_i``
``cfg_i``         in   ``cfg_t``       shadow configuration (section 4), taken at a swap
``boundary_i``    in   1               pulse-boundary strobe (one cycle): swap the active set,
                                       restart every run
``mon_valid_i``   in   1               one cycle per monitor sample (``kudu_llrf`` mon_valid_o)
``mon_u_i_i``     in   18 signed       u_k, I, Q1.17, taken with ``mon_valid_i``
``mon_u_q_i``     in   18 signed       u_k, Q
``mon_v_i_i``     in   18 signed       v_k, I, Q1.17
``mon_v_q_i``     in   18 signed       v_k, Q
``mon_index_i``   in   16              sample index k
``mon_phase_i``   in   2               1 fill, 2 flattop, 3 decay (0: none)
``mon_first_i``   in   1               k = 0: restart every run at this sample
``clear_i``       in   1               level, synchronous: release the trip when gone (section 8)
``trip_o``        out  1               latched trip, level; to ``kudu_llrf`` ``interlock_i``
``trip_cause_o``  out  3 cause_e        cause of the latched trip; ``CauseNone`` when not tripped
``trip_index_o``  out  16              index of the sample that completed the tripping run; 0
                                       when not tripped
``trip_count_o``  out  16              trips latched since reset, saturating at 65535
``gone_o``        out  1               tripped and the cause's condition has gone: a clear now
                                       releases
``cfg_active_o``  out  ``cfg_t``       the active configuration set
================  ===  ==============  ==========================================================

All inputs but ``rst_ni``'s assertion are synchronous to ``clk_i``. ``kudu_llrf``'s monitor outputs are
registered and hold between valids; this block reads them only in the cycle of
``mon_valid_i`` and may see anything in between. ``mon_last_o`` of
``kudu_llrf`` is not needed (``mon_first_i`` starts each pulse).
``trip_o``, ``trip_cause_o``, ``trip_index_o``, ``trip_count_o`` and
``cfg_active_o`` come from flops; ``gone_o`` is a compare of two flops
(the quiet timer and the active ``clear_quiet``), ANDed with ``trip_o``.

Integration: ``boundary_i`` is the rising edge of ``kudu_llrf``'s ``busy_o``;
``trip_o`` drives ``interlock_i`` (which ``kudu_llrf`` synchronizes: the path
is timed like any other, no exception needed); ``clear_i`` comes from the host.

4. Configuration struct ``kudu_interlock_pkg::cfg_t``
=====================================================

One packed struct, 240 bits, listed from the most significant field down:

=================  ====  =============  =============================================================
field              bits  format         meaning
=================  ====  =============  =============================================================
``field_en``       1                    enable the field-limit cause
``drive_en``       1                    enable the drive-limit cause
``decay_en``       1                    enable the decay-quench cause
``fall_en``        1                    enable the fill/flattop-quench cause
``field_lim_sq``   36    unsigned,      field limit squared: hit when \|v\|² ≥ this
                         LSB 2^-34
``drive_lim_sq``   36    same           drive limit squared: hit when \|u\|² ≥ this
``fall_drive_sq``  36    same           drive level of the fall cause: \|u\|² ≥ this
``ratio_min_sq``   36    same           floor of both ratio checks: sample k is checked only when
                                        \|v_(k-1)\|² ≥ this (rounding noise at small fields)
``decay_ratio``    18    unsigned       decay threshold R_d, Q0.18 (value R_d / 2^18, [0, 1))
``fall_ratio``     18    unsigned       fall threshold R_f, Q0.18
``field_count``    8     unsigned       run length N_field; 0 acts as 1
``drive_count``    8     unsigned       run length N_drive; 0 acts as 1
``decay_count``    8     unsigned       run length M_decay; 0 acts as 1
``fall_count``     8     unsigned       run length M_fall; 0 acts as 1
``clear_quiet``    24    unsigned       quiet time in clock cycles for "gone" (section 8); 0 acts
                                        as 1; set it above the sample period (e.g. 2 × SAMPLE_DIV)
=================  ====  =============  =============================================================

To program a limit L (a Q1.17 amplitude as a real number), write
round(L² · 2^34); a threshold ratio r as floor(r · 2^18) or nearest.

Double buffer. ``cfg_i`` is the shadow set; the host may change it at any
time. The active set (``cfg_active_o``) is loaded from ``cfg_i`` in the cycle
of ``boundary_i`` (visible from the next cycle) and once in the first clock
cycle after reset (so the block never runs on a zero set while the host has
programmed one); it changes at no other time. Every decision uses the active
set.

5. Number formats
=================

All arithmetic is exact integer; there is no rounding and no saturation in the
datapath except the run counters, the quiet timer and the trip count, which
saturate at their maximum.

=====================  =========================  ================================================
quantity               format                     notes
=====================  =========================  ================================================
u, v components        signed 18 bits, Q1.17      as on the monitor port
\|x\|² = re² + im²     unsigned 36 bits,          exact; range 0 to 2^35 (both components −2^17);
                       LSB 2^-34                  P_v for v, P_u for u
ratio R                unsigned 18 bits, Q0.18    R / 2^18 in [0, 1 − 2^-18]
ratio threshold T      unsigned 36 bits,          T(P, R) = ceil(R · P / 2^18), < 2^35 + 1
                       LSB 2^-34
run counters           unsigned 8 bits            saturate at 255
quiet timer            unsigned 24 bits           saturates at 2^24 − 1
trip count             unsigned 16 bits           saturates at 65535
=====================  =========================  ================================================

Ratio check. For integer P_k and real x, P_k < x ⇔ P_k < ceil(x), so

   P_v(k) · 2^18 < R · P_v(k-1)    ⇔    P_v(k) < T(P_v(k-1), R)

The left form is the definition (a model can evaluate it in 64-bit integers:
both sides are below 2^54); the right form is what the hardware compares, with
T of the previous sample formed in the idle time between samples:

   T = R · P_hi + floor(R · P_lo / 2^18) + (R · P_lo mod 2^18 ≠ 0),
   P_hi = P[35:18], P_lo = P[17:0]

(R · P = R · P_hi · 2^18 + R · P_lo). P_v(k-1) = 0 gives T = 0: a zero field
is never a collapse.

6. Per-sample behaviour
=======================

6.1 Sample order, restart and spacing
-------------------------------------

Samples are the cycles with ``mon_valid_i`` high, in order. For each sample k
the block forms, in its valid cycle c0:

- restart_k = ``mon_first_i`` or no previous sample since reset or since the
  last ``boundary_i`` or ``mon_index_i`` ≠ (previous sample's index + 1) mod
  2^16. A restart means sample k has no predecessor: every run restarts at k
  and the ratio checks of k are off. An index jump (a lost sample) is a
  restart; a long time gap with consecutive indices is not.
- spaced_k = at least ``RatioSpacing`` = 3 cycles since the previous
  ``mon_valid_i`` (any previous sample; true for the first after reset).
  Samples closer than that are still checked against the limits, but have no
  ratio check (their predecessor's T is not ready). ``kudu_llrf`` gives one
  sample per ``SAMPLE_DIV`` ≥ 128 cycles, so spaced is always true there.

6.2 Hits
--------

With P_v = \|v_k\|², P_u = \|u_k\|², the active set of the sample's compare
cycle (c0 + 3), and ratio_ok_k = not restart_k and spaced_k and
P_v(k-1) ≥ ``ratio_min_sq`` (P_v(k-1) of the previous sample, formed with the
then active set):

==========  ==================================================================================
hit         per-sample condition
==========  ==================================================================================
field       ``field_en`` and P_v ≥ ``field_lim_sq``
drive       ``drive_en`` and P_u ≥ ``drive_lim_sq``
decay       ``decay_en`` and ``mon_phase_i`` = 3 and ratio_ok_k and
            P_v(k) · 2^18 < ``decay_ratio`` · P_v(k-1)
fall        ``fall_en`` and ``mon_phase_i`` ∈ {1, 2} and ratio_ok_k and P_u ≥ ``fall_drive_sq``
            and P_v(k) · 2^18 < ``fall_ratio`` · P_v(k-1)
==========  ==================================================================================

Field and drive hits apply to every sample whatever its phase (phase 0
included). The first decay sample's predecessor is the last flattop sample:
it is checked (its ratio is the cavity's free decay).

6.3 Runs and trips
------------------

Each cause x has a run counter run_x (8 bits, reset 0). At every sample:

   base_x = restart_k ? 0 : run_x
   run_x ← hit_x ? min(base_x + 1, 255) : 0
   fire_x = hit_x and base_x + 1 ≥ max(count_x, 1)

Counters run whether or not the block is tripped; only samples move them.
``boundary_i`` and ``mon_first_i`` restart them through restart_k (a boundary
makes the next sample a restart). set_k = any fire_x; the cause of a set is the
lowest-coded firing cause (field 1, drive 2, decay 3, fall 4).

7. Pipeline and latency
=======================

c0 is the cycle of the sample's ``mon_valid_i``. No stage holds more than one
partial product of at most 19 × 10 bits or one add or compare of at most
37 bits (the 18 × 18-class rule: ``kudu_mul`` forms half products in its first
stage and adds them in its second).

=====  ======================================================================================
cycle  stage
=====  ======================================================================================
c0     ports → ``kudu_mul`` first stage (re·re, im·im half products, u and v); restart and
       spaced formed and registered with index, phase, valid
c1     ``kudu_mul`` second stage: re², im² (registered)
c2     P = re² + im² (36-bit add), loaded into P_v, P_u registers (only for a valid sample)
c3     compare stage: 5 compares of 36 bits against the limits and the previous sample's
       T, run counters, priority, release; trip register written at the end of c3. The ratio
       units start T(P_v(k)) (inputs P_v and the active R in c3)
c4     ``trip_o`` (and cause, index, count) high: 4 cycles after ``mon_valid_i``
c6     T(P_v(k), R_d) and T(P_v(k), R_f) registered, ready for sample k+1 (hence the
       spacing of 3)
=====  ======================================================================================

The latency is fixed: ``trip_o`` rises in cycle c0 + 4 exactly
(``TripLatency``) for a sample whose run completes and that is latched
(section 8). Into ``kudu_llrf`` the synchronizer adds 2 cycles and the abort 3
more to zero drive (``kudu_llrf`` specification, section 8.1): 9 cycles from
``mon_valid_o`` to zero at the DAC pins.

8. Trip latch, clear and "gone"
===============================

State: ``trip_q``, ``cause_q``, ``index_q``, ``count_q``, the quiet timer
``quiet_q`` (24 bits). In every cycle t, with the compare stage of a sample
possibly in t:

- gone(t) = ``quiet_q`` ≥ max(``clear_quiet``, 1).
- release(t) = ``trip_q`` and ``clear_i`` and gone(t).
- latch(t) = set (a sample's compare in t fires) and (not ``trip_q`` or
  release(t)).

Next state (visible at t + 1):

=============================  ======================  =====================  ==================
case                           trip, cause, index      quiet_q                trip count
=============================  ======================  =====================  ==================
latch(t)                       1, set's cause, the     0                      + 1 (saturating)
                               sample's index
release(t), no latch           0, CauseNone, 0         + 1 (saturating)       held
tripped, hit of the latched    held                    0                      held
cause in t (no release)
otherwise                      held                    + 1 (saturating)       held
=============================  ======================  =====================  ==================

"Gone" means: no sample has hit the latched cause's per-sample condition
(section 6.2, with its enable, not its run length) for at least
``clear_quiet`` cycles. The quiet timer restarts at the trip and at each such
hit while tripped: with a hit sample's compare in cycle h, gone holds from
h + 1 + max(``clear_quiet``, 1) on. While samples still offend once per sample
period, a quiet time above the period keeps the trip; after ``kudu_llrf``
aborts, no samples come and the trip can be cleared once the quiet time has
passed. A clear while not gone does nothing (it is not remembered); holding
``clear_i`` high releases at the first gone cycle.

- A latched trip survives ``boundary_i``, new pulses and configuration swaps;
  only a release or ``rst_ni`` ends it. While tripped, further fires are not
  recorded (cause and index stay those of the first trip).
- A fire in the release cycle re-trips at once with the new cause and index
  and counts as a new trip; ``trip_o`` stays high.
- ``gone_o`` = ``trip_q`` and gone(t).

9. Environment rules
====================

=============================================  =============================================
rule                                           why, and what the block does otherwise
=============================================  =============================================
no ``boundary_i`` in a sample's cycles c0 to   a swap with a sample in flight would mix sets;
c3 (the cycle of a ``mon_valid_i`` and the     ``kudu_llrf``'s busy_o rises after every sample
three after)                                   of a pulse and ≥ 1 tick before the next; an
                                               assertion flags a violation
``mon_valid_i`` spacing                        none required; below 3 cycles the ratio checks
                                               are off (6.1)
=============================================  =============================================

Reset in operation clears the trip, the counters, the quiet timer and the
pipeline valids; the active set is reloaded from ``cfg_i`` in the first cycle
after reset.

10. Accuracy
============

The comparisons are exact on the integers the monitor gives; the error is that
of v itself (Q1.17, rounded: ±0.5 LSB per component, ≤ 0.71 LSB in \|v\|).

- Limits: a limit L is met at \|v\|² ≥ ``field_lim_sq``; the step of
  2^-34 in \|v\|² is 2^-35 / L in \|v\| at amplitude L, that is 2^-18 / L
  LSB of v (0.0004 LSB at L = 0.01): far below the rounding of v.
- Ratio: threshold resolution 2^-18 = 3.8·10⁻⁶. The measured ratio of two
  samples of amplitude A LSB is off by up to about 4 · 0.71 / A = 2.83 / A.
  With a margin δ between the nominal ratio and the threshold, false hits
  need A < 2.83 / δ: set ``ratio_min_sq`` ≥ (2.83 / δ)² LSB² of 2^-34.
  Example (TESLA, T = 1 µs): the free decay ratio exp(−2 ω½T) = 0.997277; a
  threshold of 0.99 (``decay_ratio`` = 259,522) leaves δ = 0.0073, so a floor
  of A = 390 LSB (``ratio_min_sq`` = 152,100) keeps rounding from hitting. A
  loaded Q ten times lower gives 0.9731 per sample, hit at every sample.

11. Unit interfaces
===================

::

  kudu_interlock_square #(DATA_W)                  datapath, no reset flops
    in  clk_i, rst_ni                              rst_ni only disables the assertions
    in  re_i[N], im_i[N]                           cycle t (free running)
    in  load_i                                     cycle t + 2
    out mag_sq_o[2N]                               re² + im² of cycle t's inputs, loaded at the end
                                                   of t + 2 when load_i, held otherwise

  kudu_interlock_ratio #(MAG_W, RATIO_W)           datapath, no reset flops, free running
    in  clk_i, rst_ni                              rst_ni only disables the assertions
    in  ratio_i[RATIO_W], mag_sq_i[MAG_W]          cycle t
    out thresh_o[MAG_W]                            ceil(ratio · mag / 2^RATIO_W) of cycle t's inputs,
                                                   from cycle t + 3; MAG_W = 2 · RATIO_W

  kudu_interlock_trip
    in  clk_i, rst_ni, cfg_i (cfg_t)               active set
    in  eval_i                                     compare cycle c3 of a sample
    in  restart_i, spaced_i, index_i[16], phase_i[2]   the sample's, with eval_i
    in  mag_v_sq_i[36], mag_u_sq_i[36]             P_v, P_u of the sample, with eval_i
    in  decay_thresh_i[36], fall_thresh_i[36]      T of the previous sample
    in  clear_i
    out trip_o, cause_o (cause_e), index_o[16], count_o[16], gone_o

The top ``kudu_interlock`` holds the active set, the restart and spacing logic
and the c1..c3 valid, restart, spaced, index and phase pipeline.

12. Verification
================

Tests are written from this specification alone, never from the RTL; the
bit-true model decides every expected value:

=====================  ==========================================================================
run                    what it shows
=====================  ==========================================================================
``unit_interlock``     against the bit-true model, cycle by cycle: each cause; thresholds exactly
                       at the limit (P = limit, P = limit − 1; ratio exactly at R); run lengths
                       N − 1 and N; a clear while the condition holds and a clear after it has
                       gone; restart on mon_first, boundary and an index jump; close spacing;
                       configuration swap at the boundary; reset in operation; each run
                       counter, the quiet timer and the trip count driven past saturation;
                       the latency, printed as ``MEASURED interlock_latency_cycles``
``bench_interlock``    with ``kudu_llrf``: a field above the limit on the emulator trips, and
                       ``kudu_llrf`` aborts with its interlock flag and the abort index the models
                       predict; a descriptor with ω½T far above the expected decay trips the
                       decay cause; prints ``MEASURED`` monitor sample to zero drive at the DAC
                       pins, in cycles
formal                 the trip stays latched until a clear with the condition gone; the active
                       set changes only at ``boundary_i`` or the first cycle after reset
=====================  ==========================================================================

13. Implementation figures
==========================

``make synth-kudu_interlock``: the stock OpenROAD flow on ASAP7 with
``flow/kudu_interlock/config.mk`` and ``constraint.sdc`` (2,000 ps clock;
every port has ``-max`` 400 ps, inputs ``-min`` 0, outputs ``-min`` −30 ps),
run outside the repository through clock-tree synthesis and its hold repair,
and timed on placement-estimated wires at the WC (slow) and BC (fast)
corners.

=====================================  =========================================================
figure                                 value
=====================================  =========================================================
cells after synthesis                  19,207 (2,475 µm²; 1,276 flops, 416 of them reset,
                                       19 % of the area)
cells after clock-tree synthesis       24,335 (2,837.6 µm², 46 % utilization), 3,507 of
                                       them hold buffers
worst setup slack                      +66.8 ps (WC)
worst hold slack                       +0.1 ps (BC; input port ``mon_index_i[15]`` into
                                       ``index_q``)
critical path                          ``mon_u_q_i[0]`` port (400 ps input delay), eight hold
                                       buffers and its input buffer (344 ps), the first-stage
                                       half product of ``kudu_mul`` to its flop
=====================================  =========================================================

The compare stage (c3: 36-bit compares, run counters, priority, latch) is not
on the critical path. The tightest stage is the multiplier's first stage fed
straight from the monitor pins. The hold buffers that the port's ``-min`` 0
needs there take most of its slack. The worst path between flops has
+320.7 ps. Registering the pins first would cost one cycle of the 4. The
hold repair pads only to zero margin, so the worst hold sits just above zero.
The other corners, from OpenSTA on the clock-tree database, are setup
+897 ps at BC and hold +56 ps at WC. Output ports hold by at least 159 ps.
Routing and sign-off were not run.
