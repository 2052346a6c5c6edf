===========================================
kudu_vsum: eight-cavity vector-sum combiner
===========================================

.. contents::
   :depth: 2

1. Overview
===========

A cryomodule's cavities are driven by one klystron and regulated on their
calibrated vector sum. ``kudu_vsum`` takes the eight cavity probes as IF
streams of four samples per IF period, the same streams ``kudu_llrf`` takes on
``adc_data_i``. It detects each channel's I/Q, multiplies it by the channel's
complex calibration coefficient K_c (amplitude and phase), sums the eight
products exactly with guard bits, adds one complex sum offset B, rounds once
and saturates to ``DATA_W``. The sum is up-converted back to a four-phase IF
stream that drives ``kudu_llrf``'s ``adc_data_i`` directly, so ``kudu_llrf``'s
own detector recovers the sum's I/Q and closes the loop on it.

::

                 cfg_i (shadow set: K_0..K_7, enables, B)
                   │       boundary_i
                   ▼          ▼
              ┌──────────────────┐  active set (swapped at boundary_i only)
              │ kudu_vsum_ctrl   ├─────────────────────┐
              │ IF phase counter │ phase, load         │
              └──────────────────┘                     │
   strobe_i ─────────┬─────────────────────────────┐   │
                     ▼                             │   ▼
   ch_data_i[0..3] ─►┌──────────────────┐ (I,Q)  ┌─▼───────────────┐
                     │ kudu_iq_detector │───────►│ kudu_vsum_lane A│ Σ K_c·(I,Q)_c + B
                     │ × 8              │        │ 1 kudu_cmul     ├──┐
   ch_data_i[4..7] ─►│                  │───────►│ kudu_vsum_lane B├──┤ Σ K_c·(I,Q)_c
                     └────────┬─────────┘        │ 1 kudu_cmul     │  │
                              │ raw (I,Q)_c      └─────────────────┘  ▼
                              │                  ┌──────────────────────────┐
                              └─────────────────►│ kudu_vsum_out            ├─► if_o ──► kudu_llrf adc_data_i
                                                 │ total, kudu_round_sat,   ├─► if_valid_o
                                                 │ up-conversion, monitors, ├─► mon_*, sat_o, sat_count_o
                                                 │ saturation flag/count    │
                                                 └──────────────────────────┘

One clock (``clk_i``, 500 MHz on ASAP7), one active-low asynchronous reset
(``rst_ni``). The block has no sample timer of its own: ``strobe_i`` is
``kudu_llrf``'s ``adc_strobe_o``. It keeps its own IF phase counter (section
5.1), which must come out of the same reset as ``kudu_llrf``.

2. Parameters and constants
===========================

==========  =======  ===========  ===========================================================
name        default  legal range  meaning
==========  =======  ===========  ===========================================================
``DATA_W``  18       16 to 18     IF sample, I/Q and output width (module parameter);
                                  tests run at 18, the width ``kudu_llrf`` takes
==========  =======  ===========  ===========================================================

Fixed constants of ``kudu_vsum_pkg`` (they set the configuration struct, so
they do not follow ``DATA_W``):

=================  =====  =============================================================
constant           value  meaning
=================  =====  =============================================================
``NumCh``          8      channels
``CoefW``          20     calibration coefficient component width, Q3.17
``CoefFrac``       17     coefficient fraction bits
``OffW``           18     sum offset component width, Q1.17
``OffFrac``        17     sum offset fraction bits
``SatCountW``      16     saturation counter width
``Latency``        12     cycles from ``strobe_i`` to ``if_o`` / ``mon_valid_o``
``MinStrobeGap``   16     fewest cycles between two strobes
=================  =====  =============================================================

An illegal ``DATA_W`` stops elaboration.

3. Ports
========

``N`` is ``DATA_W``. Packed channel arrays hold channel c in bits
``[c*N +: N]`` (channel 0 in the low bits), each element a two's complement
number.

==================  ===  ===============  ==============================================================
port                dir  width            meaning
==================  ===  ===============  ==============================================================
``clk_i``           in   1                clock, 500 MHz
``rst_ni``          in   1                reset, active low, the same as ``kudu_llrf``'s: asserted
                                          asynchronously, released synchronously to ``clk_i``
``cfg_i``           in   ``vsum_cfg_t``   shadow set, copied to the active set at ``boundary_i``
``boundary_i``      in   1                swap strobe: pulse start (rising edge of ``kudu_llrf`` busy)
``strobe_i``        in   1                sample strobe (``kudu_llrf`` ``adc_strobe_o``)
``ch_data_i``       in   NumCh × N        IF samples of the eight probes, taken in the strobe cycle
``sat_clear_i``     in   1                clears the sticky saturation flag and the counter
``if_o``            out  N                the sum as an IF sample, to ``kudu_llrf`` ``adc_data_i``
``if_valid_o``      out  1                ``if_o`` took a new sample in this cycle (strobe + 12)
``mon_valid_o``     out  1                monitor outputs took a new sample in this cycle (strobe + 12)
``mon_phase_o``     out  2                IF phase of that sample
``mon_sum_i_o``     out  N                the sum's I (rounded, saturated)
``mon_sum_q_o``     out  N                the sum's Q
``mon_ch_i_o``      out  NumCh × N        each channel's detected I, before calibration
``mon_ch_q_o``      out  NumCh × N        each channel's detected Q, before calibration
``mon_sat_o``       out  1                that sample's sum saturated (I or Q)
``sat_o``           out  1                sticky: some sample saturated since reset or the last clear
``sat_count_o``     out  16               samples saturated since reset or the last clear, saturating
``active_o``        out  ``vsum_cfg_t``   the active set
==================  ===  ===============  ==============================================================

All inputs but ``rst_ni``'s assertion are synchronous to ``clk_i`` (the converter interface retimes the
ADC channels outside the block). All outputs come from flops, are reset to
zero, and hold their value between updates. ``if_valid_o`` and
``mon_valid_o`` are the same strobe; ``if_o`` needs none, since ``kudu_llrf``
takes it at a fixed delay after its own strobe.

The monitor gives each channel's detected I/Q *before* calibration, enabled
or not: it is what the host needs to find K_c, and the calibrated channel
value is K_c·(I, Q)_c, exactly computable from it and the active set.

4. Configuration struct ``vsum_cfg_t``
======================================

One packed struct (``kudu_vsum_pkg``), 364 bits. The first field is the most
significant.

===============  =========  ===========  ================================================
field            bits       format       meaning
===============  =========  ===========  ================================================
``ch_en``        [363:356]  8 bits       bit c enables channel c
``offset_re``    [355:338]  Q1.17        sum offset B, real (I) part
``offset_im``    [337:320]  Q1.17        sum offset B, imaginary (Q) part
``coef[c].re``   [40c+39 :  Q3.17        calibration coefficient K_c, real part
                 40c+20]
``coef[c].im``   [40c+19 :  Q3.17        calibration coefficient K_c, imaginary part
                 40c]
===============  =========  ===========  ================================================

``coef`` is a packed array ``vsum_coef_t [NumCh-1:0]`` of the struct
``{re, im}`` (``re`` the upper 20 bits), so ``coef[c]`` sits at bits
``[40c+39:40c]``.

Every field is double-buffered: ``cfg_i`` is the shadow set, read only in a
``boundary_i`` cycle (section 7). The enables are part of the set so that a
pulse never runs with a channel dropped half-way.

Use: K_c = g_c·e^(−iφ_c)/n for a probe of gain g_c and phase φ_c relative
to the cavity field and n enabled channels, so the sum is the mean calibrated
field. B removes additive probe offsets o_c given in the I/Q domain:
B = −Σ_(c enabled) K_c·o_c (computed by the host). A DC offset of the IF
samples themselves (an ADC offset) turns into a phasor rotating at the IF
after detection and is not removed by B; the converter interface trims it.

5. Number formats and arithmetic
================================

Qm.n and rounding as in the ``kudu_llrf`` specification, section 6: Qm.n is
two's complement with m integer bits including the sign and LSB 2^-n;
``round(x, s) = (x + 2^(s-1)) >> s`` with an arithmetic shift (floor), on the
exact integer; a saturation clamps to the two's complement range of the target
width. Integers below are the raw codes.

=================================  ====================  =========================
quantity                           format                width at N = 18
=================================  ====================  =========================
IF sample x, detected I and Q,     Q1.(N−1)              18
sum output, ``if_o``
coefficient K (each component)     Q3.17                 20
sum offset B (each component)      Q1.17                 18
product P_c (each component)       LSB 2^−(N+16), exact  N + 21 = 39
sum S (each component)             LSB 2^−(N+16), exact  N + 24 = 42
=================================  ====================  =========================

5.1 IF phase
------------

The block counts its strobes from reset: the first strobe after reset is
sample 0 with IF phase 0, and sample n has phase p_n = n mod 4. This is
``kudu_llrf``'s sample-timer rule, so the two counters agree as long as both
leave the same reset and ``kudu_vsum`` sees every ``adc_strobe_o``. If only one
of them is reset, the recovered sum is rotated by a multiple of 90°.

5.2 Detection (per channel, every strobe)
-----------------------------------------

x_c,n is ``ch_data_i[c]`` in the strobe cycle of sample n; x_c,(n−1) is the
previous strobe's sample (0 before the first strobe after reset). Each channel
is one ``kudu_iq_detector``, exactly the ``kudu_llrf`` detector (its
specification, section 6.2):

=====  ===================  ===================
p_n    I_c                  Q_c
=====  ===================  ===================
0      x_c,n                x_c,(n−1)
1      x_c,(n−1)            −x_c,n
2      −x_c,n               −x_c,(n−1)
3      −x_c,(n−1)           x_c,n
=====  ===================  ===================

Negation saturates: −(−2^(N−1)) gives 2^(N−1) − 1. Detection runs for every
channel at every strobe, enabled or not, in and between pulses.

5.3 Calibration and sum
-----------------------

With (Kr_c, Ki_c) the active coefficient codes of channel c, forced to
(0, 0) when the active ``ch_en[c]`` is 0, and (Br, Bi) the active offset codes:

  Pr_c = I_c·Kr_c − Q_c·Ki_c,      Pi_c = I_c·Ki_c + Q_c·Kr_c

  Sr = Br·2^(N−1) + Σ_(c=0..7) Pr_c,      Si = Bi·2^(N−1) + Σ_(c=0..7) Pi_c

all exact integers (LSB 2^−(N+16)). No intermediate value can overflow:
\|P_c\| ≤ 2^(N+19), \|Σ P_c\| ≤ 2^(N+22), \|B·2^(N−1)\| ≤ 2^17·2^(N−1) = 2^(N+16),
so \|S\| < 2^(N+23) fits N + 24 bits. The order of the additions does not change
the result.

5.4 The one rounding and saturation
-----------------------------------

  sI = sat_N(round(Sr, 17)),   sQ = sat_N(round(Si, 17))

(``kudu_round_sat`` with ``SHIFT`` = 17: the coefficient's fraction bits.)
The sample's saturation flag is sat_n = (Sr out of range) OR (Si out of
range), where out of range means round(S, 17) outside [−2^(N−1), 2^(N−1) − 1].
This is the only rounding and the only counted saturation point.

5.5 Up-conversion
-----------------

The output IF sample of sample n, with the phase p_n of that same sample
(``kudu_llrf`` specification, section 6.6):

=====  ===============
p_n    ``if_o``
=====  ===============
0      sI
1      −sQ
2      −sI
3      sQ
=====  ===============

Negation saturates as in 5.2 (not counted).

``kudu_llrf``'s detector at its sample n sees x'_n = ``if_o`` of sample n and
x'_(n−1) = ``if_o`` of sample n − 1, and recovers

=====  ==========================
p_n    (I, Q) seen by kudu_llrf
=====  ==========================
0, 2   (sI_n, sQ_(n−1))
1, 3   (sI_(n−1), sQ_n)
=====  ==========================

that is, the sum exactly for a constant sum (the one exception: a component
at −2^(N−1) negated comes back as −2^(N−1) + 1), and in general each
component of the sum with at most one sample of lag, as from any real
four-phase IF probe.

6. Pipeline schedule and latency
================================

Cycle 0 is the strobe cycle of sample n. "Cycle c" is the cycle a value is
held by its register.

=======  =======================================================================
cycle    stage
=======  =======================================================================
0        ``strobe_i``; ``ch_data_i`` enters the eight detectors with phase p_n;
         the phase counter advances
1        detected (I, Q)_c of all channels; at the end of this cycle each lane's
         operand chain loads its four channels' (I, Q) and enable-gated K from
         the active set, and the offset B is taken
2–5      lane A issues channels 0, 1, 2, 3 and lane B channels 4, 5, 6, 7 into
         their ``kudu_cmul``, one channel per cycle
5–8      products P_c out of the multipliers (latency 3)
6–9      lane accumulators: A starts at B·2^(N−1) + P_0, B at P_4, then one
         product added per cycle (one add per stage)
10       total S = A + B lane sums (one add of N + 24 bits)
11       sI, sQ = round and saturate (one rounding add and a clip); sat_n
12       ``if_o`` (up-converted), ``if_valid_o``, ``mon_*``; ``sat_o`` and
         ``sat_count_o`` include sample n
=======  =======================================================================

Latency = 12 cycles from ``strobe_i`` to ``if_o`` (limit 14). The outputs of
sample n hold from cycle 12 of sample n to cycle 12 of sample n + 1. With
``kudu_llrf``'s ``cfg_i.adc_delay`` set to 12 (13 or 14 also take the same
sample), its strobe-to-DAC latency is 18 + 12 = 30 cycles (limit 32).

No stage holds more than one partial product of an 18×18-class multiply
(``kudu_mul`` splits the 20-bit coefficient into two 10-bit halves against
the 18-bit data) or one add followed by a select.

Strobes must be at least ``MinStrobeGap`` = 16 cycles apart (``kudu_llrf``
gives at least 128); a closer strobe is an input error, flagged by an
assertion, with outputs undefined until two clean strobes have passed. A reset
restarts the rule: it drops the samples in flight (section 8), so the first
strobe after the release may follow the last one before the reset by any
number of cycles.

Resource choice: the strobe comes at most every 128 cycles, but the latency
limit is 14. Sharing the complex multipliers trades multipliers for cycles:

=====================================  ==========  ========  ================================
arrangement                            kudu_mul    latency   note
=====================================  ==========  ========  ================================
one ``kudu_cmul`` per channel          32          11        adder tree of 4 levels (9 terms)
four ``kudu_cmul``, 2 channels each    16          11
**two** ``kudu_cmul``, **4 each**      **8**       **12**    chosen
one ``kudu_cmul`` for all 8            4           15        over the limit of 14
=====================================  ==========  ========  ================================

Two shared multipliers are a quarter of the multiplier area of one per
channel for one cycle more, and leave two cycles of the 14 spare. The operand
chains (shift registers loaded in cycle 1) put a register, never a select,
in front of each multiplier.

7. Double-buffer swap rule
==========================

- ``cfg_i`` is read only in a cycle with ``boundary_i`` high: at the end of
  that cycle it is copied whole into the active set. ``active_o`` shows the
  new set from the next cycle. The active set changes at no other time.
- Sample n is computed with the active set shown in its cycle 1, i.e. with
  every boundary in a cycle up to and including its strobe cycle. A boundary
  in the strobe cycle applies to that sample; a boundary one cycle later
  applies from the next sample on. A sample never mixes two sets.
- ``boundary_i`` is tied to the rising edge of ``kudu_llrf``'s ``busy_o``:
  the previous pulse's samples are all past cycle 1, and the new pulse's first
  sample comes at least one sample tick later, so a pulse runs on one set.
- After reset the active set is all zero: every channel disabled, B = 0, the
  sum and ``if_o`` are 0 until the first boundary.

8. Flags, counters and errors
=============================

============================  ====================================================================
item                          behaviour
============================  ====================================================================
``mon_sat_o``                 sat_n of the sample on the monitor
``sat_o``                     set by any saturated sample; cleared by reset or ``sat_clear_i``
``sat_count_o``               counts saturated samples (I or Q or both: one count); stops at 65535
``sat_clear_i``               in cycle t: from cycle t + 1 the flag and count cover only the samples
                              whose outputs appear in cycle t + 1 or later
strobes closer than 16        assertion; outputs undefined until two clean strobes have passed
unknown input                 assertion: ``ch_data_i`` known at a strobe, ``cfg_i`` at a boundary
reset in operation            asynchronous: outputs, flags, counter, active set, phase counter and
                              detector history go to zero at once; samples in flight are dropped
============================  ====================================================================

A sample's saturation update happens in its cycle 11 (visible in cycle 12,
with ``mon_valid_o``); ``sat_clear_i`` in that same cycle 11 gives a count of
1 (or 0) from cycle 12, never losing the sample.

9. Accuracy
===========

- The sum is exact up to the one rounding: each component of the output is
  within [−0.5, 0.5) LSB of 2^−(N−1) of the exact Σ K_c·(I, Q)_c + B, unless
  saturated.
- Coefficient resolution 2^−17, four times finer than ``kudu_llrf``'s C
  (Q3.15 at N = 18), range [−4, 4) per component. Quantizing a coefficient
  moves each of its components by at most 2^−18, so a channel's product moves
  by at most √2·2^−18·\|x\| per component: 0.71 LSB (N = 18) for a full-scale
  probe. Over eight channels the worst case is 5.7 LSB, the root-sum-square
  2.0 LSB; at C's resolution it would be four times that.
- Guard bits: none are lost. The sum holds N + 24 bits, three above the
  largest product for the eight terms and room for B (section 5.3).
- IF round trip into ``kudu_llrf``: exact for a constant sum (section 5.5),
  one-sample lag per component otherwise; 1 LSB at −2^(N−1) (negation clip).

10. Unit interfaces
===================

All units take ``clk_i`` and ``rst_ni``. Strobes are one cycle wide.
``SumW`` = N + 24. The top wires exactly these.

::

  kudu_iq_detector #(DATA_W)                          shared unit (kudu_llrf specification, 10)
    in  valid_i (strobe_i), x_i[N], phase_i[2]
    out valid_o, i_o[N], q_o[N]                       (latency 1)

  kudu_vsum_ctrl
    in  strobe_i, boundary_i, cfg_i (vsum_cfg_t)
    out phase_o[2]                                    IF phase of a strobe in this cycle
    out sample_phase_o[2]                             IF phase of the latest strobe, from cycle 1
    out active_o (vsum_cfg_t)                         active set
    out coef_re_o[8][20], coef_im_o[8][20]            active coefficients gated by the enables
    out offset_re_o[18], offset_im_o[18]

  kudu_vsum_lane #(DATA_W)                            four channels on one kudu_cmul
    in  load_i                                        cycle 1: load the operand chain
    in  det_i_i[4][N], det_q_i[4][N]
    in  coef_re_i[4][20], coef_im_i[4][20]
    in  init_re_i[SumW], init_im_i[SumW]              accumulator start, taken with load_i
    out valid_o, acc_re_o[SumW], acc_im_o[SumW]       lane sum, cycle 9

  kudu_vsum_out #(DATA_W)
    in  valid_i, acc_a_re_i, acc_a_im_i, acc_b_re_i, acc_b_im_i [SumW]   cycle 9
    in  phase_i[2]                                    the sample's IF phase, held since cycle 1
    in  det_i_i[8][N], det_q_i[8][N]                  detector outputs, held since cycle 1
    in  sat_clear_i
    out if_o, if_valid_o, mon_* , sat_o, sat_count_o  (cycle 12)

  kudu_cmul #(DATA_W, 20), kudu_mul, kudu_round_sat   shared units (kudu_llrf specification, 10)

11. Integration with kudu_llrf
==============================

================================  ===========================================
kudu_vsum                         kudu_llrf
================================  ===========================================
``clk_i``, ``rst_ni``             the same clock and the same reset
``strobe_i``                      ``adc_strobe_o``
``if_o``                          ``adc_data_i``
``boundary_i``                    rising edge of ``busy_o``
(latency 12)                      ``cfg_i.adc_delay`` = 12 (12 to 14 work)
================================  ===========================================

``kudu_llrf``'s descriptor then selects the ADC source (``det_emu`` = 0) and
its C acts on the calibrated sum (C = 1, code 32768, leaves it unchanged).

12. Verification
================

Tests are written from this specification alone, never from the RTL; the
bit-true model decides every expected value.

=================  ==========================================================================
run                what it shows
=================  ==========================================================================
``unit_vsum``      bit for bit against the model: random coefficients, offsets and inputs;
                   saturation corners (I, Q, both, negative full scale, counter stop and
                   clear); channel enables; a swap in mid-stream landing at the boundary
                   (boundary in the strobe cycle and one cycle later); reset in operation;
                   random initial state; latency measured (``strobe_to_if_cycles``)
``bench_vsum``     with ``kudu_llrf``: eight probes made from one cavity model, each with its
                   own gain, phase and offset, calibrated back; ``kudu_llrf`` closes the loop
                   on the sum; both chains against their models sample for sample;
                   strobe to DAC measured
formal ``vsum``    the active set changes only in the cycle after ``boundary_i``
=================  ==========================================================================

13. Implementation figures
==========================

``make synth-kudu_vsum``: the stock OpenROAD flow on ASAP7 with
``flow/kudu_vsum/config.mk`` and ``constraint.sdc`` (2,000 ps clock; every
port has ``-max`` 400 ps, inputs ``-min`` 0, outputs ``-min`` −30 ps), run
outside the repository through clock-tree synthesis and its hold repair, and
timed on placement-estimated wires at the WC (slow) and BC (fast) corners.

The target passes: 39,672 cells, 4,891 µm², worst setup +108 ps and hold
+5.0 ps after the clock tree and its hold repair (the flow's figures; below,
OpenSTA on the saved databases with the wires estimated again).

=================================  ===================  ===================
after clock-tree synthesis         setup WC / BC        hold WC / BC
=================================  ===================  ===================
before the hold repair             +317 / +1,189 ps     −292 / −210 ps
after the hold repair              +104 / +972 ps       +46 / +5.5 ps
=================================  ===================  ===================

Port hold sets the cell count. The inputs' ``-min`` 0 is measured against
the ideal clock at the port, but the flops see that edge through 180 to
222 ps (BC) and 270 to 322 ps (WC) of clock tree, five levels of BUFx24. So
every flop fed straight from an input fails hold before the repair: 1,686
endpoints at BC, the 364-bit active set from ``cfg_i``, the detectors'
``ch_data_i`` registers and the reset pins fed from ``rst_ni`` (its removal
is timed exactly as in ``kudu_llrf``'s constraints). The repair pads each
input bit once, in front of all its loads, and the rest behind logic, so the
count follows the 512 input bits, not the endpoints. The BUFx2 rows are the
flow with the platform's don't-use list, the second with the flow's repair
command rerun on its database without the limit:

===============================  =========  ============  =================
hold cell                        cells      of instances  hold after repair
===============================  =========  ============  =================
BUFx2, 11 to 13 ps each at BC    7,394      20 %          −91 ps: the
                                                          resizer's limit
BUFx2, limit lifted              9,396      25 %          0 ps
HB4xp67, 38 to 49 ps at BC       2,720 + 4  7 %           +5 ps (target)
                                 BUFx2
===============================  =========  ============  =================

``kudu_llrf`` meets the same constraints with 4,384 BUFx2 for its 198
buffered inputs in 67,357 cells, inside its limit; this block has 512 input
bits in about 37,000 cells. ``flow/kudu_vsum/config.mk`` therefore lets the library's
hold buffer HB4xp67 through the platform's don't-use list (which drops every
``*xp*`` cell), keeps BUFx2 for the port buffers and repairs hold to 5 ps;
no other step places HB4xp67. The hold cells are twice as slow at WC, so the
worst setup path is now an input: ``ch_data_i[54]`` through its hold cells
and a detector's negation into its Q register, +104 ps, ahead of the
multiplier stage at +317 ps.

The RTL cannot remove the padding. Each input bit is taken by a rising-edge
flop in its own cycle (``cfg_i`` in the boundary cycle, ``ch_data_i`` in the
strobe cycle), so each needs the clock tree's delay, however many flops it
feeds; a falling-edge capture would take it half a cycle before the edge
this specification names. ``cfg_i`` has no stable window around the boundary
cycle (section 7), so no hold exception applies to it. A clock tree of BUFx4
to BUFx16f instead of BUFx24 shortens the insertion delay by only about
20 ps.

Synthesis: 34,487 cells, 4,426 µm² (25 % of it in 3,005 flops); HB4xp67 in
the mapping library moves the result by two cells, and none is mapped onto
it.

Not run: routing. There is no routed slack, DRC count or gate-level
simulation result; routing will move the 5 ps of hold padding, and the
congestion the platform drops the ``*xp*`` cells for is not measured.
