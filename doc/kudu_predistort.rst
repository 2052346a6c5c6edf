======================================================
kudu_predistort: klystron gain and phase predistortion
======================================================

.. contents::
   :depth: 2

1. Overview
===========

``kudu_predistort`` sits between kudu_llrf's DAC pins and the vector
modulator. It compensates the klystron's AM/AM and AM/PM curves with a
complex correction taken from a table over the drive amplitude:

  u' = P(\|u\|²)·u

P is read from a table of ``DEPTH`` complex entries over \|u\|² and
interpolated linearly between the two neighbouring entries. The table is
double-buffered: the host writes the shadow bank through a write port while
the active bank is read, and the banks swap only at a boundary strobe, so a
pulse never mixes two tables. Bypass passes the input through bit for bit.
The latency from the input strobe (kudu_llrf's ``dac_update_o``) to the
output strobe is 12 cycles, fixed.

::

   in_i_i, in_q_i ─┬──────────────────── u delay (11 cycles) ─────────────────┬──────────┐
   in_valid_i      │                                                          │          │
                   ▼                                                          ▼          ▼
            ┌──────────────┐  s = |u|²  ┌──────────────────────┐  P_j,Δ  ┌─────────┐ P ┌──────────┐
            │ _mag         ├───────────►│ _table               ├────────►│ _interp ├──►│ _apply   ├─► out_i_o
            │ I², Q², add  │            │ index j, fraction f, │  f      │ P_j+f·Δ │   │ P·u,     │   out_q_o
            └──────────────┘            │ 2 banks × (even, odd)│         └─────────┘   │ round,   │   out_valid_o
                                        │ one-port RAMs        │                       │ sat,     │─► sat_o, sat_count_o
   tab_wr_* ───────────────────────────►│ shadow write port    │                       │ bypass,  │
   tab_commit_i, boundary_i, cfg_i ────►│ swap control         ├── bank, bypass ──────►│ zero     │
                                        └──────────────────────┘                       └──────────┘
   in_i_i, in_q_i ── zero detect (every cycle) ───────────────────────────────────────────►

The block is usable alone: it meets kudu_llrf only at pins (the DAC pins,
``dac_update_o`` and, for the boundary, the rising edge of ``busy_o``). It
does not import ``kudu_pkg``.

Why a table over \|u\|² and not over \|u\|: \|u\|² is exact, needs no square root
and costs two squares and one add (three cycles); the standard klystron and
TWT curves (Saleh's AM/AM A(r) = αr/(1 + βr²) and AM/PM Φ(r) = αr²/(1 + βr²))
and their inverses are smooth functions of r², and the grid is densest near
saturation, where the curves bend most.

2. Parameters
=============

==========  =======  ============================================  =========================================
parameter   default  legal range                                   notes
==========  =======  ============================================  =========================================
``DATA_W``  18       16 to 18                                      N below; tested at 18
``DEPTH``   256      power of two, 16 to 1024 (simulation);        entries per bank; LN = log2(DEPTH)
                     256 for synthesis on the ASAP7 RAM macros
==========  =======  ============================================  =========================================

An illegal value stops elaboration. Fixed constants (``kudu_predistort_pkg``):

================  =====  =======================================================
constant          value  meaning
================  =====  =======================================================
``FracW``         17     bits of the interpolation fraction f
``Latency``       12     cycles from ``in_valid_i`` to ``out_valid_o``
``CountW``        16     width of ``sat_count_o``
================  =====  =======================================================

3. Ports
========

======================  ===  ===============  ==============================================================
port                    dir  width            meaning
======================  ===  ===============  ==============================================================
``clk_i``               in   1                clock, 500 MHz
``rst_ni``              in   1                reset, active low: asserted asynchronously, released
                                              synchronously to ``clk_i``
``cfg_i``               in   ``cfg_t``        shadow configuration, taken at ``boundary_i``
``boundary_i``          in   1                strobe: pulse boundary (kudu_llrf ``busy_o`` rising edge)
``tab_wr_valid_i``      in   1                table write: one entry into the shadow bank
``tab_wr_addr_i``       in   LN               entry index j
``tab_wr_data_i``       in   2·N              entry: [N-1:0] real part, [2N-1:N] imaginary part
``tab_commit_i``        in   1                strobe: the shadow bank is complete; swap at the next boundary
``in_valid_i``          in   1                input strobe (kudu_llrf ``dac_update_o``)
``in_i_i``              in   N signed         drive u, I (kudu_llrf ``dac_i_o``), Q1.(N-1)
``in_q_i``              in   N signed         drive u, Q (kudu_llrf ``dac_q_o``), Q1.(N-1)
``out_valid_o``         out  1                output strobe, ``Latency`` cycles after ``in_valid_i``
``out_i_o``             out  N signed         predistorted drive u', I, Q1.(N-1); holds between strobes
``out_q_o``             out  N signed         predistorted drive u', Q, Q1.(N-1); holds between strobes
``sat_o``               out  1                the sample delivered at the latest output strobe saturated
``sat_sticky_o``        out  1                some delivered sample saturated since the last boundary
``sat_count_o``         out  ``CountW``       delivered samples that saturated since the last boundary
``active_bank_o``       out  1                bank read by samples (0 or 1)
``swap_pending_o``      out  1                a commit waits for the next boundary
``table_valid_o``       out  1                a bank has been swapped in since reset
======================  ===  ===============  ==============================================================

All inputs but ``rst_ni``'s assertion are synchronous to ``clk_i`` (kudu_llrf drives them from flops).
All outputs come from flops. ``in_valid_i`` may come in any cycle, even
every cycle: the pipeline is fully pipelined, one sample per cycle at most;
behind kudu_llrf it comes once per ``SAMPLE_DIV`` cycles.

4. Configuration struct ``cfg_t``
=================================

``kudu_predistort_pkg::cfg_t`` (packed):

==========  ====  ================================================================
field       bits  meaning
==========  ====  ================================================================
``bypass``  1     1: u' = u bit for bit (no table, no saturation)
==========  ====  ================================================================

``cfg_i`` is the shadow set; it is copied into the active set at every
``boundary_i``. After reset the active set has ``bypass`` = 1.

5. Number formats and arithmetic
================================

Notation as in kudu_llrf's specification, section 6: Qm.n is two's
complement, m integer bits including the sign, LSB 2^-n; ``round(x, s) =
(x + 2^(s-1)) >> s`` with an arithmetic shift (floor), on the exact integer;
``sat_N`` clamps to [−2^(N-1), 2^(N-1) − 1] and flags. With N = ``DATA_W``,
LN = log2(``DEPTH``), F = ``FracW`` = 17:

==================  ================================  ==========================================
quantity            format                            notes
==================  ================================  ==========================================
u = (ur, ui)        Q1.(N-1) per component            input, signed N bits
s = ur² + ui²       unsigned integer, 2N bits         exact; \|u\|² = s·2^-(2N-2), 0 ≤ s ≤ 2^(2N-1)
ONE                 2^(2N-2)                          s at \|u\|² = 1
j                   unsigned, LN bits                 table index
f                   unsigned, F bits                  fraction, f/2^F in [0, 1)
entry P_j           Q3.(N-3) per component            [−4, 4), LSB 2^-(N-3); 1.0 is 2^(N-3)
Δ = P_(j+1) − P_j   N + 1 bits per component          exact
P (interpolated)    Q3.(N-3) per component            never saturates
p = P·u             2N + 1 bits per component         exact, LSB 2^-(2N-4)
u'                  Q1.(N-1) per component            output
==================  ================================  ==========================================

5.1 Index and fraction
----------------------

The position on the table grid is x = \|u\|²·DEPTH = s / 2^(2N-2-LN): entry j
sits at \|u\|² = j/DEPTH, that is at drive amplitude r_j = sqrt(j/DEPTH)
(entry 0 at zero drive, entry 64 at half amplitude for DEPTH = 256).

::

   j_raw = s >> (2N-2-LN)                                  (integer part of x)
   f_raw = (s >> (2N-2-LN-F)) mod 2^F                      (the F bits below it; lower bits dropped)
   if s >= ONE or j_raw >= DEPTH-1:   j = DEPTH-1,  f = 0  (clamp: last entry, no interpolation)
   else:                              j = j_raw,    f = f_raw

At N = 18, DEPTH = 256: j = s[33:26], f = s[25:9], clamp when s[35:34] ≠ 0
or s[33:26] = 255.

So the last entry covers \|u\|² ≥ (DEPTH − 1)/DEPTH (amplitude ≥ 0.99804 at
DEPTH = 256) and everything beyond full scale, including the corners of the
square where both components are large; there P = P_(DEPTH-1) exactly.
Exact grid points: s = j·2^(2N-2-LN) gives f = 0 and P = P_j exactly, for
example u = (a·2^(N-1-LN/2), b·2^(N-1-LN/2)) with j = a² + b² when LN is even
(at N = 18, DEPTH = 256: u = (a·2^13, b·2^13)).

5.2 Interpolation
-----------------

Per component (real and imaginary parts alike), with Δ = P_(j+1) − P_j:

  P = (P_j·2^F + f·Δ + 2^(F-1)) >> F

that is P_j + round(f·Δ, F). Because 0 ≤ f < 2^F, P lies between P_j and
P_(j+1) (both included): it fits N bits and never saturates. With f = 0,
P = P_j whatever P_(j+1) holds (the clamp case never uses P_(j+1), which does
not exist for j = DEPTH − 1).

5.3 Correction and output
-------------------------

::

   pr = Pr·ur − Pi·ui          (exact, 2N+1 bits)
   pi = Pr·ui + Pi·ur
   u'r = sat_N(round(pr, N-3)) u'i = sat_N(round(pi, N-3))
   sat = sat flag of u'r OR sat flag of u'i

An entry of exactly 1.0 (re = 2^(N-3), im = 0) gives u' = u bit for bit, so an
identity table is also exact (not only bypass).

5.4 Output selection
--------------------

For each sample, in its load cycle (section 6):

========================================  ========================  =======
condition (first that holds)              delivered u'              sat
========================================  ========================  =======
zero follow active (section 5.5)          (0, 0)                    0
sample's bypass (section 7)               (ur, ui), the input       0
otherwise                                 section 5.3               sat
========================================  ========================  =======

The sample's bypass is ``bypass`` of its active configuration OR NOT
``table_valid`` (section 7): until a table has been swapped in after reset,
the block passes the drive through.

5.5 Zero follow
---------------

kudu_llrf zeroes its DAC pins at once on an abort (interlock, bus error),
between updates, without a ``dac_update_o``. The block follows at once, in
both modes: ``in_i_i`` and ``in_q_i`` are registered every cycle; when both
are zero in cycle c, the output register is cleared at the end of cycle c+1,
so ``out_i_o`` = ``out_q_o`` = 0 from cycle c+2. A sample whose load cycle is
c+1 is then delivered as zero (its output strobe still comes, with ``sat_o``
= 0 and no count). The output stays zero until the next load of a sample
whose load cycle does not follow a zero-input cycle.

Exact per-cycle rule for the output register (value visible from the next
cycle), with z(c) = (in_i_i = 0 and in_q_i = 0 in cycle c):

::

   if z(c-1):            out ← (0, 0), sat_o ← 0    (and a load in cycle c, if any, still strobes)
   elif load in cycle c: out ← selected u' of that sample, sat_o ← its sat
   else:                 out, sat_o hold

``out_valid_o`` is high in cycle c+1 exactly when cycle c is a load cycle.
After reset out = (0, 0), ``sat_o`` = 0, ``out_valid_o`` = 0. A sample with
u = 0 is delivered as zero either way (P·0 = 0); with kudu_llrf the only
visible effect is that the output goes to zero 2 cycles after the DAC pins
instead of 12.

6. Pipeline schedule and latency
================================

Cycle 0 is the cycle of ``in_valid_i`` (the DAC pins hold u from this
cycle). Every stage holds at most one 18×18 partial product (``kudu_mul``'s
half products) or one add of at most 38 bits followed by a select.

=====  ================================================================================
cycle  stage
=====  ================================================================================
0      u registered (the pins are registered every cycle)
1–2    ur², ui² (two ``kudu_mul``, latency 2)
3      read cycle: s = ur² + ui² (36-bit add), j, f, clamp, RAM addresses to the macros;
       the sample's bank and bypass are taken in this cycle
4      RAM data out; P_j, P_(j+1) by the parity of j; Δ = P_(j+1) − P_j (19-bit subtract)
5–6    f·Δr, f·Δi (two ``kudu_mul``)
7      P = (P_j·2^F + 2^(F-1) + f·Δ) >> F: one 38-bit add (P_j·2^F + 2^(F-1) is a bit
       concatenation)
8–10   P·u (``kudu_cmul``, latency 3)
11     load cycle: round and saturate (``kudu_round_sat``), bypass and zero select,
       saturation flag and count
12     ``out_valid_o``; ``out_*_o`` hold u' from this cycle
=====  ================================================================================

``Latency`` = 12, the bound (at most 12). With kudu_llrf in front (``L_CTRL`` =
18) the DAC of a sample reaches the vector modulator 30 cycles after
``adc_strobe_o``. Measured as ``MEASURED latency_cycles=12`` by
``unit_predistort``.

Table storage. The 2·DEPTH·2N bits (18,432 at the defaults) are above the
4,096-bit limit for flops, so each bank is two one-port RAMs behind
``kudu_ram_1p``: an even half (entries 0, 2, 4, …) and an odd half (1, 3,
5, …), ``DEPTH``/2 words each. Entries j and j+1 always sit in different
halves, so one read of each half gives both neighbours in one cycle:

=========  =====================  =====================
j          even half address      odd half address
=========  =====================  =====================
even, 2m   m → P_j                m → P_(j+1)
odd, 2m+1  m + 1 → P_(j+1)        m → P_j
=========  =====================  =====================

(For j = DEPTH − 1 the even address wraps to 0; that word is unused since
f = 0.) Under synthesis each half is one ASAP7 ``fakeram7_128x64`` macro
(128 words of 64 bits; an entry uses the low 2N bits): four macros. Pairs of
entries in one word would need 4N = 72-bit words and duplicated writes; two
reads of one macro per sample would cost a cycle of the 12. In simulation
``kudu_ram_1p`` is the project's own model of the same one-port RAM.

7. Double-buffer swap rule
==========================

State (reset values): active bank A = 0, ``swap_pending`` = 0,
``table_valid`` = 0, active configuration with ``bypass`` = 1. All change at
the end of a cycle and show from the next cycle; ``active_bank_o``,
``swap_pending_o`` and ``table_valid_o`` show A, ``swap_pending`` and
``table_valid``.

In every cycle c, with pend = ``swap_pending`` OR ``tab_commit_i``:

============================  =============================================================
condition in cycle c          effect from cycle c+1
============================  =============================================================
``boundary_i`` and pend       A ← NOT A; ``table_valid`` ← 1; ``swap_pending`` ← 0;
                              active configuration ← ``cfg_i``
``boundary_i``, not pend      active configuration ← ``cfg_i``
no ``boundary_i``             ``swap_pending`` ← pend
============================  =============================================================

- Reads: a sample takes its bank (A), its ``bypass`` and ``table_valid`` in its
  read cycle, cycle 3 after its ``in_valid_i``. A sample with ``in_valid_i``
  in cycle t therefore uses the new set of a boundary in cycle B exactly when
  t + 3 > B. Behind kudu_llrf every sample at a boundary is a between-pulse
  sample with u = 0, so no pulse mixes two sets.
- Writes: a write presented in cycle w (``tab_wr_valid_i``) is registered and
  applied in cycle w + 1 to the shadow bank of cycle w + 1, NOT A(w+1), entry
  ``tab_wr_addr_i``. So writes up to cycle B − 1 land in the bank that a swap
  at B makes active, and a write in cycle B or later lands in the new shadow.
  A write never meets a read of the same RAM in one cycle: reads use A, writes
  NOT A of the same cycle. There is no back-pressure.
- Host protocol: write all entries of the shadow bank, pulse ``tab_commit_i``
  (in the cycle after the last write or later), wait for ``swap_pending_o`` to
  fall before writing the next table. After a swap the shadow bank holds the
  previous table (both banks must be written once after reset before the
  second swap means anything).
- A commit in the cycle of a boundary is taken by that boundary.

RAM contents are not reset. A bank that was never written holds unknown
values; ``table_valid`` keeps them out of the output until the first swap.

8. Errors, flags and counters
=============================

================  ===================================================================
output            rule
================  ===================================================================
``sat_o``         loaded with each delivered sample's sat (section 5.4), at its load
                  cycle; 0 when zero follow clears the output
``sat_sticky_o``  set by a delivered sample with sat; cleared by a boundary
``sat_count_o``   delivered samples with sat, saturating at 2^16 − 1; cleared by a
                  boundary
================  ===================================================================

A sample counts in the period that holds its output strobe: a boundary in
cycle B makes ``sat_count_o`` = (1 if the sample loaded in cycle B saturated,
else 0) and ``sat_sticky_o`` likewise from B + 1; a sample loaded in cycle B
or later counts in the new period. Bypassed and zero-followed samples never
count. There are no error conditions: every input word is legal (any
address of LN bits names an entry), and overflow saturates.

9. Accuracy
===========

Every figure below is derived here, not measured: ``unit_predistort`` checks
the RTL bit for bit against the bit-true model, and ``bench_predistort``
measures the closed-loop effect (section 11).

- \|u\|² is exact. The position x = \|u\|²·DEPTH loses only the bits of s below f:
  the fraction error is below 2^-F = 7.6·10⁻⁶ of a segment.
- Interpolation arithmetic against exact linear interpolation of the stored
  entries at the exact position: at most 0.5 LSB of P (rounding) plus
  \|Δ\|·2^-F LSB (fraction truncation), per component. For \|Δ\| below 2^12 LSB
  (an entry step of 1/8) that is under 0.54 LSB of 2^-(N-3).
- Output: u' differs from (P_exact·u) rounded by at most \|u\|·\|δP\| + 0.5 LSB per
  component; one LSB of P (2^-15) times \|u\| = 1 is 4 output LSB (2^-17), so
  with \|δP\| ≤ 0.54·√2 LSB of P the output error is below 3.6 LSB at full
  scale (2.7·10⁻⁵ of full scale), 0.5 LSB near zero drive.
- Grid: linear interpolation in \|u\|² of a correction P(r²) errs by at most
  h²/8·max|d²P/d(r²)²| with h = 1/DEPTH (about 1.9·10⁻⁶·max|P''| at 256
  entries). In amplitude, segment j spans r from sqrt(j/DEPTH) to
  sqrt((j+1)/DEPTH): the first segment covers r in [0, 1/16] at DEPTH = 256,
  segments near full scale span 0.002 in r.
- Last segment: for \|u\|² ≥ (DEPTH−1)/DEPTH, P = P_(DEPTH-1) (held, not
  interpolated).
- Entry range: \|P\| up to 4 per component at 2^-15 (3·10⁻⁵ relative, 0.0003 dB,
  0.0017° at \|P\| = 1).

10. Unit interfaces
===================

All units take ``clk_i``; all but ``kudu_ram_1p`` take ``rst_ni``. Strobes are
one cycle wide; datapath flops are unreset and qualified by a reset valid
pipeline. The top wires exactly these.

::

  kudu_ram_1p #(WIDTH, DEPTH)                   one-port RAM, synchronous read, no reset
    in  ce_i, we_i, addr_i[$clog2(DEPTH)], wdata_i[WIDTH]
    out rdata_o[WIDTH]                          the word read by ce_i && !we_i in the cycle
                                                before; unknown after a write; holds otherwise
    (fakeram7_128x64 under SYNTHESIS: WIDTH <= 64, DEPTH = 128; own model otherwise)

  kudu_predistort_mag #(DATA_W)
    in  valid_i, re_i[N], im_i[N]
    out valid_o, sq_sum_o[2N]                   s = re² + im², valid_o and sq_sum_o 2 cycles
                                                after valid_i; sq_sum_o is a combinational
                                                add of registered squares

  kudu_predistort_bank                          swap control, section 7
    in  boundary_i, commit_i, cfg_i (cfg_t)
    out active_bank_o, swap_pending_o, table_valid_o, active_cfg_o (cfg_t)

  kudu_predistort_table #(DATA_W, DEPTH)        index, RAMs, neighbour read
    in  rd_valid_i, sq_sum_i[2N]                the read cycle (cycle 3)
    in  active_bank_i, bypass_i                 bypass_i: the sample's (cfg OR NOT table_valid)
    in  wr_valid_i, wr_addr_i[LN], wr_data_i[2N]  the write port, registered inside
    out valid_o                                 cycle 5 (data registered at the end of cycle 4)
    out base_re_o[N], base_im_o[N]              P_j
    out delta_re_o[N+1], delta_im_o[N+1]        Δ
    out frac_o[F], bypass_o

  kudu_predistort_interp #(DATA_W)
    in  valid_i, base_re_i, base_im_i, delta_re_i, delta_im_i, frac_i, bypass_i  (cycle 5)
    out valid_o, p_re_o[N], p_im_o[N], bypass_o                                  (cycle 8)

  kudu_predistort_apply #(DATA_W)
    in  valid_i, p_re_i, p_im_i, bypass_i       cycle 8
    in  u_re_i[N], u_im_i[N]                    the sample's u, aligned with valid_i
    in  zero_i                                  z of the previous cycle (registered pins zero)
    in  boundary_i
    out out_valid_o, out_i_o, out_q_o, sat_o, sat_sticky_o, sat_count_o[16]

11. Test runs
=============

=====================  ==========================================================  ==========
run                    what it checks                                              status
=====================  ==========================================================  ==========
``make lint``          Verilator -Wall, slang (also with -DSYNTHESIS), Verible     clean
``make elab``          Yosys: no latch, loop, undriven or multiply driven net       clean
``unit_predistort``    against the bit-true model: first and last entries, exact   PASS
                       grid points, interpolation, clamp beyond full scale, a
                       swap during a pulse landing at the next boundary, writes
                       at the boundary, bypass, identity table, saturation and
                       its count, zero follow, reset in operation, random tables
                       and inputs; prints ``MEASURED latency_cycles`` (12)
``bench_predistort``   kudu_llrf DAC, kudu_predistort, klystron model (saturating  PASS
                       AM/AM and AM/PM), kudu_llrf ext_drive pins: flattop field
                       error against the set point, RMS 6,727 LSB with bypass,
                       0.73 LSB with the inverse table (maximum 10,064 and 1.41);
                       DAC to output 12 cycles
layout                 ORFS on ASAP7 at 2,000 ps (section 12)                       see 12
=====================  ==========================================================  ==========

12. Implementation figures
==========================

``make synth-kudu_predistort``: the stock OpenROAD flow on ASAP7 with
``flow/kudu_predistort/config.mk`` and ``constraint.sdc`` (2,000 ps clock;
every port has ``-max`` 400 ps, inputs ``-min`` 0, outputs ``-min`` −30 ps),
run outside the repository through clock-tree synthesis and its hold repair,
and timed on placement-estimated wires at the WC (slow) and BC (fast)
corners. The table is four ``fakeram7_128x64`` macros.

==========================  =========  ==========  ================  ==============
step                        cells      area µm²    worst setup       worst hold
==========================  =========  ==========  ================  ==============
synthesis                   20,027     3,986       —                 —
clock-tree synthesis        22,412     4,217.6     +404.1 ps (WC)    +0.2 ps (BC)
==========================  =========  ==========  ================  ==============

The clock-tree row holds the target's own figures. The cells are standard
cells, 1,222 of them hold buffers. The area includes the macros'
1,444.6 µm², at 42 % utilization. The worst setup path is a ``kudu_mul``
first stage (an 18 × 9 partial product of the squarer, from ``in_im_q``),
which gives a minimum period of 1,596 ps. The worst hold path runs from the
input port ``in_i_i[0]`` into ``in_re_q[0]`` through 14 hold buffers. The
hold repair pads only to zero margin, so the worst hold sits just above
zero. The other corners, from OpenSTA on the clock-tree database, are setup
+1,235 ps at BC and hold +41 ps at WC. Output ports hold by at least 197 ps.

Not run: routing. There is no routed slack, DRC count or gate-level
simulation result.
