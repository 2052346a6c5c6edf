==============================================
kudu_lsq: least-squares accumulator
==============================================

.. contents::
   :depth: 2

1. Overview
===========

``kudu_lsq`` identifies the cavity from ``kudu_llrf``'s monitor port. For a
chosen range of one pulse it forms the normal equations ZᵀZ·z = ZᵀV of the
least-squares method of *Superconducting cavity driving with FPGA
controller*, section 3 (Eqs. (4)–(8)): every sample k gives two rows, the real
and imaginary parts of

  v_k = E_k·v_(k−1) + F·u_(k−λ),   E_k = a + i·Δω_kT,

with a = (1 − ω½T), the detuning Δω_kT decomposed on polynomial base
functions of the sample's position in the range, and F = F_r + i·F_i. The sums
are exact integers: nothing is rounded, so a host solves Eq. (8) from the
result record in double precision, with no error from the hardware.

::

   cfg_i (shadow) ──► active set (swapped at boundary_i) ──► active_o
                              │
   mon_valid_i ──┐   ┌────────▼──────────┐ row start, n,    ┌───────────────────┐
   mon_index_i   ├──►│ kudu_lsq_ctrl     ├─ operands ─────► │ kudu_lsq_mac      │
   mon_phase_i   │   │ pulse open/close, │                  │ one kudu_mul,     │
   mon_first_i   │   │ row and range     │                  │ microprogram,     │
   mon_last_i    │   │ rules, flags,     │                  │ base functions,   │
   mon_u/v_*_i ──┘   │ done timing       │                  │ temporaries       │
   busy_i ──────────►│                   │                  └────────┬──────────┘
   boundary_i ──────►└────────┬──────────┘                  addend, destination
                              │ close: meta, snapshot       ┌────────▼──────────┐
                              └────────────────────────────►│ kudu_lsq_acc      │──► record_o
                                                            │ accumulator file, │──► done_o
                                                            │ 4 skewed segments │
                                                            └───────────────────┘

One clock (``clk_i``, 500 MHz on ASAP7), one active-low asynchronous reset
(``rst_ni``). The block needs no sample timer: it works on the monitor
stream, one row per sample, with samples at least 128 cycles apart
(``kudu_llrf``'s ``SAMPLE_DIV`` ≥ 128).

2. Parameters and constants
===========================

==============  =======  ===========  ===============================================
parameter       default  legal range  meaning
==============  =======  ===========  ===============================================
``POLY_ORDER``  2        1 to 3       L: detuning base functions b_0 … b_L
==============  =======  ===========  ===============================================

An illegal ``POLY_ORDER`` stops elaboration. The record layout does not
depend on it: entries above L are zero.

Constants of ``kudu_lsq_pkg``:

================  =====  ==================================================================
constant          value  meaning
================  =====  ==================================================================
``DataW``         18     monitor u and v components, Q1.17 (integers in [−2^17, 2^17 − 1])
``MaxOrder``      3      largest L; sizes the record arrays
``NumPairs``      6      base-function pairs (i, j), 1 ≤ i ≤ j ≤ MaxOrder
``BaseFrac``      17     base functions b_1 … b_L are integers in [0, 2^17)
``MaxShift``      12     largest base-function span exponent s
``MaxRows``       4095   rows accumulated per pulse at most (a pulse has ≤ 4096 samples)
``RowsW``         12     width of the row count
``IndexW``        16     width of the sample index
``SumW0``         49     width of the sums of 37-bit terms (section 5.3)
``SumW1``         65     width of the sums of 53-bit terms
``SumW2``         82     width of the sums of 70-bit terms
``AccW``          84     accumulator width inside the block (4 segments of 21 bits)
``RowBusy``       104    cycles the datapath works on one row (section 6)
================  =====  ==================================================================

3. Ports
========

===================  ===  ==================  ===========================================================
port                 dir  width               meaning
===================  ===  ==================  ===========================================================
``clk_i``            in   1                   clock, 500 MHz
``rst_ni``           in   1                   reset, active low: asserted asynchronously, released
                                              synchronously to ``clk_i``
``cfg_i``            in   ``lsq_cfg_t``       shadow set, copied to the active set at ``boundary_i``
``boundary_i``       in   1                   swap strobe: rising edge of ``kudu_llrf``'s ``busy_o``
``busy_i``           in   1                   ``kudu_llrf``'s ``busy_o`` (its fall ends an aborted pulse);
                                              tie high when not available
``mon_valid_i``      in   1                   monitor sample valid (one cycle)
``mon_u_i_i``        in   18 signed           u_k, I
``mon_u_q_i``        in   18 signed           u_k, Q
``mon_v_i_i``        in   18 signed           v_k, I
``mon_v_q_i``        in   18 signed           v_k, Q
``mon_index_i``      in   16                  sample index k
``mon_phase_i``      in   2                   1 fill, 2 flattop, 3 decay
``mon_first_i``      in   1                   k = 0: the pulse's first sample
``mon_last_i``       in   1                   the pulse's last sample
``done_o``           out  1                   one cycle: ``record_o`` holds a new result from this cycle
``record_o``         out  ``lsq_record_t``    result record of the last closed pulse (section 4.2)
``active_o``         out  ``lsq_cfg_t``       the active set
===================  ===  ==================  ===========================================================

All inputs but ``rst_ni``'s assertion are synchronous to ``clk_i`` and taken in the cycle of
``mon_valid_i`` (the monitor outputs of ``kudu_llrf`` are registered and hold
between valids). All outputs come from flops, reset to zero; ``record_o``
changes only in the cycle ``done_o`` is high and holds until the next
``done_o``.

4. Structs
==========

4.1 Configuration ``lsq_cfg_t``
-------------------------------

One packed struct, 40 bits, first field most significant.

==============  =======  ==========================================================
field           bits     meaning
==============  =======  ==========================================================
``enable``      [39]     0: pulses are not opened (no rows, no record, no done)
``range_sel``   [38:37]  0 decay, 1 fill, 2 flattop, 3 sample window (section 5.2)
``u_lag``       [36]     λ: a row for sample k takes u_(k−λ); 1 for ``kudu_llrf``
``base_shift``  [35:32]  s, the base-function span 2^s rows; above 12 acts as 12
``win_start``   [31:16]  first row index k of the window (``range_sel`` = 3)
``win_len``     [15:0]   rows in the window; the window is k ∈ [win_start, win_start + win_len)
==============  =======  ==========================================================

After reset the active set is all zero (disabled, decay, λ = 0, s = 0).

4.2 Result record ``lsq_record_t``
----------------------------------

One packed struct, 1,768 bits, first field most significant. Sums are two's
complement integers; packed arrays hold element j in bits ``[base + W·j +: W]``
(element 0 in the low bits).

================  =============  ======  =====================================================
field             bits           width   meaning
================  =============  ======  =====================================================
``aborted``       [1767]         1       closed by ``boundary_i`` or the fall of ``busy_i`` (5.4)
``row_limit``     [1766]         1       an in-range row was not accumulated: 4095 rows reached
``seq_err``       [1765]         1       an index not the previous one's + 1, or a first mark mid-pulse
``overrun``       [1764]         1       a sample came while the datapath was busy: ignored
``base_clip``     [1763]         1       an accumulated row had n ≥ 2^s (b_1 clipped)
``range_sel``     [1762:1761]    2       the active set's ``range_sel`` at the close
``u_lag``         [1760]         1       the active set's ``u_lag`` at the close
``base_shift``    [1759:1756]    4       the active set's ``base_shift`` at the close (raw)
``rows``          [1755:1744]    12      rows accumulated, 0 to 4095
``first_index``   [1743:1728]    16      sample index k of the range's first row (n = 0); 0 if none
``zz_p[0..3]``    [1727:1468]    4 × 65  Σ P·b_j
``zz_pp[0..5]``   [1467:976]     6 × 82  Σ P·b_i·b_j, pairs in the order (1,1) (1,2) (1,3) (2,2) (2,3) (3,3)
``zz_q[0..3]``    [975:716]      4 × 65  Σ Q·b_j
``zz_r[0..3]``    [715:456]      4 × 65  Σ R·b_j
``zv_x[0..3]``    [455:196]      4 × 65  Σ X·b_j
``zz_u``          [195:147]      49      Σ U
``zv_s``          [146:98]       49      Σ S
``zv_g``          [97:49]        49      Σ G
``zv_h``          [48:0]         49      Σ H
================  =============  ======  =====================================================

The record is 1,768 bits: under 4,096, so it is held in flops. So is the
accumulator file behind it: one 84-bit register per sum the order uses, 19 at
L = 2 (1,596 bits) and 26 at L = 3 (2,184 bits), no storage macro. A pulse with
no accumulated row gives all sums zero.

5. Arithmetic
=============

5.1 Rows, unknowns and the normal equations
-------------------------------------------

A row exists for a sample k of an open pulse when the sample before it in the
pulse had index k − 1. It uses the sample's v = (v_r, v_i) = v_k, the previous
sample's v' = v_(k−1), and u = (u_r, u_i) = u_(k−λ): the previous sample's u
when λ = 1, this sample's when λ = 0. All are the monitor's integers
(LSB 2^−17).

Unknowns, U = L + 4 of them, in this order:

  z = [ a, c_0, c_1, …, c_L, F_r, F_i ]ᵀ,   a = 1 − ω½T,   Δω_kT = Σ_j c_j·b_j(n)

The two rows of sample k, from Eqs. (4) and (5), with n its position in the
range:

====================  =========  ===========================================================
row                   V          Z
====================  =========  ===========================================================
Eq. (4), real part    v_r        [ v'_r,  −v'_i·b_0(n), …, −v'_i·b_L(n),  u_r,  −u_i ]
Eq. (5), imag. part   v_i        [ v'_i,   v'_r·b_0(n), …,  v'_r·b_L(n),  u_i,   u_r ]
====================  =========  ===========================================================

Per accumulated row the block forms eight exact products of two samples:

=====  ==========================  =====  ==========================
P      v'_r² + v'_i²               U      u_r² + u_i²
Q      v'_r·u_r + v'_i·u_i         S      v'_r·v_r + v'_i·v_i
R      v'_r·u_i − v'_i·u_r         G      u_r·v_r + u_i·v_i
X      v'_r·v_i − v'_i·v_r         H      u_r·v_i − u_i·v_r
=====  ==========================  =====  ==========================

and adds them into the sums of the record (section 4.2). The host assembles
ZᵀZ (symmetric; upper triangle) and ZᵀV from the record, for 0 ≤ i ≤ j ≤ L:

=========================  ===================================  ================  ===========
ZᵀZ entry                  from the record                      ZᵀV entry         record
=========================  ===================================  ================  ===========
(a, a)                     ``zz_p[0]``                          a                 ``zv_s``
(a, c_j)                   0                                    c_j               ``zv_x[j]``
(a, F_r)                   ``zz_q[0]``                          F_r               ``zv_g``
(a, F_i)                   −``zz_r[0]``                         F_i               ``zv_h``
(c_0, c_j)                 ``zz_p[j]``
(c_i, c_j), i ≥ 1          ``zz_pp[m(i, j)]``
(c_j, F_r)                 ``zz_r[j]``
(c_j, F_i)                 ``zz_q[j]``
(F_r, F_r) = (F_i, F_i)    ``zz_u``
(F_r, F_i)                 0
=========================  ===================================  ================  ===========

with m(i, j) the pair index of 4.2 ((1,1) → 0, (1,2) → 1, (1,3) → 2, (2,2) → 3,
(2,3) → 4, (3,3) → 5). The zeros are exact: each is the sum of two terms that
cancel in the two rows of a sample. Distinct entries are stored once: ΣP is
both (a, a) and (c_0, c_0); ΣQ both (a, F_r) and (c_0, F_i).

In decay u = 0, so ``zz_u``, ``zz_q``, ``zz_r``, ``zv_g`` and ``zv_h`` are zero
and the host solves the L + 2 unknowns [a, c_0 … c_L]. With ``kudu_llrf``'s
exact pole form, E = exp(−ω½T)·e^(iΔωT): a and Σ c_j b_j estimate its real and
imaginary parts, and ω½T = −ln\|E\|, Δω_kT = arg E.

5.2 Range selection
-------------------

Each row is in or out of the range:

==============  =========  ================================================================
``range_sel``   range      a row for sample k is in the range when
==============  =========  ================================================================
0               decay      the u sample (k − λ) has ``mon_phase`` 3
1               fill       the u sample has ``mon_phase`` 1
2               flattop    the u sample has ``mon_phase`` 2
3               window     win_start ≤ k < win_start + win_len (17-bit sum, no wrap)
==============  =========  ================================================================

The u sample's phase decides, so with λ = 1 the first decay sample's row (its
u is the last flattop drive) is out of the decay range and every decay row has
u = 0 exactly. The first in-range row of a pulse starts the range:
``first_index`` = its k. For every in-range row, n = k − ``first_index``,
taken modulo 2^16 (an index that wraps inside a range is a sequence error).

A fill range assumes the cavity starts from rest: ``kudu_llrf``'s emulator
clears its state at a pulse's first sample, but the monitor's v_0 (and one
component of v_1, through the detector's pairing) still carries the previous
pulse's residual field, so rows 1 and 2 break Eq. (3). After a pulse that left
the cavity charged, wait for the field to decay, or take a window from k = 3.
Likewise the first decay rows still carry the last flattop drive through the
detector's pairing: behind ``kudu_vsum``, which adds one more sample of
pairing, the default decay range misses section 7's ω½T bound (−1.46·10⁻³ in
``system_bench``), and a window from decay row 3 meets it (−6.7·10⁻⁴).

Base functions of n, with s = min(``base_shift``, 12):

- b_0 = 1;
- b_1 = min(n, 2^s − 1)·2^(17−s), in [0, 2^17) (``base_clip`` when n > 2^s − 1);
- b_j = floor(b_(j−1)·b_1 / 2^17) for j = 2 … L.

So b_j ≈ 2^17·(n/2^s)^j, scaled so every base function is a 17-bit unsigned
integer and each product with it one 18×18 partial product. The host picks s
with the range length at most 2^s (s = 11 for 1,500 rows) and evaluates b_j(n)
with the same integer recipe.

5.3 Widths
----------

Sample components lie in [−2^17, 2^17 − 1]. Each product of two is in
[−2^34 + 2^17, 2^34]; a sum of two in [−2^35 + 2^18, 2^35]: P and U in [0, 2^35],
37 bits signed. b_j < 2^17, b_i·b_j < 2^34. At most MaxRows = 4095 < 2^12 rows
are summed, which adds 12 bits:

========================  ========================  ==========  =============  ==========
sum                       term bound                term width  sum bound      field
========================  ========================  ==========  =============  ==========
ΣP, ΣQ, ΣR, ΣX (j = 0),   ≤ 2^35                    37          < 2^47         65 (array)
ΣU, ΣS, ΣG, ΣH                                                                 49
Σ (P,Q,R,X)·b_j, j ≥ 1    < 2^35·2^17 = 2^52        53          < 2^64         65
Σ P·b_i·b_j, i, j ≥ 1     < 2^35·2^34 = 2^69        70          < 2^81         82
========================  ========================  ==========  =============  ==========

No sum can overflow its field, for any input: the full-scale corner
(every component −2^17 over 4095 rows, s = 12) stays inside. The block
accumulates in 84-bit registers and copies the field's low bits into the
record. Nothing is rounded anywhere: the base-function floor is part of the
base's definition, not a rounding of a result.

5.4 Pulses, closing and the done strobe
---------------------------------------

A pulse opens at an accepted sample with ``mon_first_i`` while no pulse is
open and the active set has ``enable``; it closes once, and each close gives
one ``done_o``. The rules, applied in every cycle c with ``mon_valid_i`` that
is not an overrun, in this order:

1. ``mon_first_i``: if a pulse is open, the sample is ignored and sets
   ``seq_err`` on it. Otherwise, if ``enable``, a new pulse opens: flags,
   ``rows``, ``first_index`` and the range cleared; this sample has no row;
   go on with rule 4.
2. Otherwise, with no open pulse: the sample is ignored.
3. Otherwise: if the previous sample's index + 1 (17 bits) is not k,
   ``seq_err`` and no row. Else the row is classified (5.2). An in-range row
   is accumulated when ``rows`` < 4095 (else ``row_limit``); an in-range row
   with k = win_start + win_len − 1 in window mode closes the pulse; an
   out-of-range row after the range started closes it.
4. If the pulse is still open and ``mon_last_i`` is set, it closes.
5. The sample becomes the previous sample of the pulse (v, u, index, phase).

Then, in the same cycle c, a pulse that is still open closes, ``aborted``,
when ``boundary_i`` is high or ``busy_i`` falls (low in c, high in c − 1).
So at most one close happens per cycle.

Overrun. Let r be the cycle of the last accumulated row's ``mon_valid_i``. The
datapath is busy in cycles r + 1 … r + ``RowBusy``. A valid in a busy cycle is
ignored entirely (no open, row or close), and sets ``overrun`` on the open
pulse. ``kudu_llrf`` spaces samples by at least 128 cycles, so this is bad
input only.

Done timing. A close in cycle c gives ``done_o`` high in cycle

  max(c + 3, r + RowBusy + 3)

with r as above (the last row's accumulation is then complete). ``record_o``
shows the pulse's sums, ``rows``, ``first_index``, the flags and the settings
echo from that cycle on. A close waits only for the row in flight; while it
waits every sample is an overrun and no pulse is open, so no second close can
come: at most one close ever waits.

What each kind of pulse gives:

=========================================  ==================================================
pulse                                      record at its ``done_o``
=========================================  ==================================================
normal, range ends before the pulse        closed by the first out-of-range row (or the
                                           window's last row); later samples are ignored
normal, range runs to the end              closed at ``mon_last_i``, after that sample's row
aborted by ``kudu_llrf`` (no last mark)    closed at the fall of ``busy_i`` (or at the next
                                           ``boundary_i`` when ``busy_i`` is tied high):
                                           ``aborted``, the rows received so far
range empty (e.g. decay length 0)          closed at ``mon_last_i`` with ``rows`` = 0, sums 0
skipped by ``kudu_llrf`` (no sample)       nothing: the pulse never opened
=========================================  ==================================================

5.5 Double-buffer swap rule
---------------------------

``cfg_i`` is read only in a cycle with ``boundary_i`` high; at the end of that
cycle it is copied whole into the active set, which ``active_o`` shows from the
next cycle. A sample in the boundary's cycle is handled with the old set, and
a pulse still open at the boundary closes (``aborted``) with the old set's echo,
so no pulse ever uses two sets. ``kudu_llrf`` raises ``busy_o`` before the first
sample of a pulse and after every sample of the previous one.

6. Pipeline schedule
====================

Cycle 0 is the cycle of a row's ``mon_valid_i``. The datapath runs one
microprogram per row on one ``kudu_mul`` (18×18 signed, latency 2), one
partial product issued per cycle:

=====================  ================================================  ======================
group                  partial products                                  count
=====================  ================================================  ======================
sample products        the 16 products of P … H, each 18×18              16
base functions         W_ij = b_i·b_j, 1 ≤ i ≤ j ≤ L (b_(j+1) =          L(L+1)/2
                       floor(W_(1,j)/2^17) comes from the same product)
weighted sums          P, Q, R, X (37 bits, 3 chunks) × b_j, j ≥ 1       12·L
                       P (3 chunks) × W_ij (34 bits, 2 chunks)           3·L(L+1)
=====================  ================================================  ======================

That is 35, 61 and 94 partial products for L = 1, 2 and 3. A wide operand is
split into chunks of 17 unsigned bits and a signed top chunk, each fitting a
signed 18-bit operand; each partial product goes to its sum shifted by the
chunks' weights, so every sum stays exact.

Step i of the microprogram runs in cycle 2 + i:

======================  ===============================================================
cycle                   stage
======================  ===============================================================
0                       ``mon_valid_i``: the sample is registered
1                       row decision (5.4); the row's v, v', u, n and s are registered
2                       step 0; b_1 registered; accumulators cleared (first row only)
2 + i                   step i: operand select into the multiplier's operand registers
3 + i, 4 + i            ``kudu_mul`` (two stages)
5 + i                   temporaries P, Q, R, X take their product (one 37-bit add);
                        base weights W_ij (and b_2, b_3) registered; shift by the
                        chunks' weight and invert for a subtracted product
6 + i … 9 + i           accumulate: four skewed 21-bit segments with a registered
                        carry each, so back-to-back products into one sum need no stall
102                     last segment written at L = 3 (step 93); 69 at L = 2
======================  ===============================================================

Order of the steps: the eight products of P, Q, R, X (each also added to its
j = 0 sum), W_11, the eight of U, S, G, H, then W_12 and W_22, the weighted sums
of b_1, W_13, W_23 and W_33, the weighted sums of b_2 and b_3, and the P·W_ij
sums. A temporary or weight is read no earlier than four steps after its last
product.

No stage holds more than one partial product or one add of at most 37 bits
(the accumulate segments add 21 bits behind a select of the accumulator).
``RowBusy`` = 104 covers every L. Samples come every ≥ 128 cycles, so a row is
done before the next; a close waits at most for the row in flight (5.4), and a
new pulse opens only in a cycle that is not busy, so at most one close is ever
waiting for its ``done_o``.

7. Accuracy
===========

The record is exact (5.3): the only errors of an identification are those of
the data and of the model. For the host:

- converting each sum to IEEE double rounds it to 2^−53 relative; with the
  columns scaled (v and u by 2^−17, b_j by 2^−17) ZᵀZ for the bench's pulse has
  a condition number of 9.0·10³ (fill) and 1.6·10³ (decay) (double-precision
  run of that pulse): the solve adds below 10^−11 relative;
- the 18-bit quantization of v and u (±½ LSB): below 10^−5 relative on ω½T and
  F, 0.01 Hz on the detuning for the bench's pulse (double-precision run of the
  bench's pulse without and with the rounding);
- ``kudu_llrf``'s detector pairs the I of one emulator output with the Q of the
  one before (its section 6.2, a four-phase IF with two samples per I/Q). A
  changing field then carries a component that alternates from sample to
  sample, of size ½·\|v_(k−1) − v_(k−2)\|, in both V and the regressors; their
  correlated part biases the estimate by about (\|Δv\|/\|v\|)². This is the
  dominant error on the bench and the bounds below are set by it.

Bench pulse (section 9, ``bench_lsq``): ``kudu_llrf``'s first-order emulator
(``pole_exact`` = 0: Eq. (3) exactly as the rows model it), ``det_emu`` = 1,
``fb_en`` = 0, ``ff_en`` = 1, FF = 0.5 + 0i in fill and flattop, C = D = 1,
u0 = 0, no beam; fill 1,500, flattop 300, decay 1,500 samples; ω½T =
23,423,913 (2^−34; 1.3635·10⁻³), F = 40,210,762 + 12,438,646i (2^−34;
2.45·10⁻³·e^(0.3i)), ``detune_start`` = 5,397,215 (2^−34; 2π·50 Hz·1 µs),
``fill_slope`` = 58,951,981 (2^−46; +200 Hz over the fill), ``flat_slope`` =
−147,379,953 (2^−46; −100 Hz over the flattop); ``kudu_lsq`` with L = 2,
λ = 1, s = 11. The field peaks at 0.72 of full scale and the decay starts
at 0.71.

Reference and bounds. The programmed values are the reference: ω½T, F, and the
detuning line of row k, Δω_(k−1)T, the value ``kudu_llrf``'s detuning generator
holds for sample k − 1 (its section 6.5; the row's u sample). A
double-precision NumPy run of the bench's pulse, with the 18-bit rounding and
the detector's pairing and an LS solve as above, gives the expected error;
each bound is set at about three times it (the measured fill detuning, 2.16
Hz on the bench's IF parity, leaves a margin of 1.4):

==============  =====================  =================  ===========================
range           figure                 double-precision   bound
==============  =====================  =================  ===========================
decay           ω½T relative           −1.9·10⁻⁴          1·10⁻³ (0.1 %)
decay           detuning, worst row    0.91 Hz            3 Hz (1.885·10⁻⁵ rad)
fill            ω½T relative           1.3·10⁻³           5·10⁻³ (0.5 %)
fill            detuning, worst row    1.11 Hz            3 Hz
fill            \|F − F_prog\|/\|F\|   1.1·10⁻³           5·10⁻³
==============  =====================  =================  ===========================

Without the pairing the same run gives errors below 10⁻⁵ and 0.01 Hz: the
bounds are the detector's, not the accumulator's. The flattop range is
ill-conditioned for this pulse (field and drive nearly constant, so a and F
trade against each other), as the reference paper expects: there it only
estimates F with ω½T known. The bench does not judge it.

8. Unit interfaces
==================

All units take ``clk_i`` and ``rst_ni``; strobes are one cycle wide. Cycles
are those of section 6 (0 = the row's ``mon_valid_i``).

::

  kudu_lsq_ctrl                         active set, row and pulse rules (5.4), done timing
    in  cfg_i, boundary_i, busy_i, mon_* (the top's inputs)
    out row_start_o, row_first_o        cycle 2: a row starts (the pulse's first row)
    out row_n_o[16], row_shift_o[4]     n and min(s, 12) of the row, held until the next
    out row_vr_o, row_vi_o, row_vpr_o,  v, v' and u of the row, held until the next
        row_vpi_o, row_ur_o, row_ui_o
    out fire_o, fire_meta_o             answer the waiting close now (record snapshot), with
                                        its rows, first index, flags and settings echo
    out active_o

  kudu_lsq_mac #(POLY_ORDER)            microprogram, multiplier, temporaries, base weights
    in  row_start_i, row_first_i, row_n_i, row_shift_i, row_* data
    out clear_o                         clear the accumulators (cycle 2 of a first row)
    out add_valid_o, add_dest_o[5],     one addend per cycle: 84 bits, already inverted for
        add_value_o[84], add_cin_o      a subtracted product (add_cin_o = 1 completes it)
    out running_o                       a product is still on its way

  kudu_lsq_acc #(POLY_ORDER)            accumulator file, skewed segment adds, record
    in  clear_i, add_* , fire_i, fire_meta_i
    out done_o, record_o                the cycle after fire_i

  kudu_mul                              shared unit (kudu_llrf specification, 10)

9. Verification
===============

Tests are written from this specification alone; the bit-true model decides
every expected value.

=================  ==========================================================================
run                what it shows
=================  ==========================================================================
``unit_lsq``       record and ``done_o`` cycle bit for bit against the model: random streams
                   at every ``range_sel`` and both λ, L = 1, 2, 3; a full-length (4,096
                   samples) range at full scale (every component −2^17, and ±full scale at
                   random) to check the widths; windows at the pulse's ends and empty;
                   aborts by ``busy_i``, ``boundary_i`` and ``mon_first_i``; index gaps,
                   overruns, more than 4,095 rows; a swap at the boundary; reset in operation;
                   random initial state
``bench_lsq``      with ``kudu_llrf`` (section 7's pulse) over the decay and, in a second
                   pulse started with the cavity at rest, the fill: both chains against their models; NumPy solves Eq. (8)
                   from the record in double precision and checks section 7's bounds; the
                   figures are printed as ``MEASURED`` lines
formal ``lsq``     ``record_o`` changes only in a cycle with ``done_o``; the active set
                   changes only in the cycle after ``boundary_i``
=================  ==========================================================================

10. Implementation figures
==========================

``make synth-kudu_lsq``: the stock OpenROAD flow on ASAP7 with
``flow/kudu_lsq/config.mk`` and ``constraint.sdc`` (2,000 ps clock; every
port has ``-max`` 400 ps, inputs ``-min`` 0, outputs ``-min`` −30 ps),
``POLY_ORDER`` = 2, run outside the repository through clock-tree synthesis
and its hold repair, and timed on placement-estimated wires at the WC (slow)
and BC (fast) corners.

==========================  =========  ==========  ================  ==============
step                        cells      area µm²    worst setup       worst hold
==========================  =========  ==========  ================  ==============
synthesis                   24,176     3,326.7     —                 —
clock-tree synthesis        29,516     3,707.8     +421.1 ps (WC)    +0.3 ps (BC)
==========================  =========  ==========  ================  ==============

The clock-tree row holds the target's own figures: 2,114 of the cells are
hold buffers, at 34 % utilization of an 11,054 µm² core. There are
4,048 flops. The worst setup path is the first accumulator segment's
read-add-write: the destination index from ``kudu_lsq_mac`` selects the
accumulator, and the 21-bit segment add is written back. The worst hold path
runs from the input port ``cfg_i[12]`` into the active set
(``u_ctrl.active_o[12]``) after its hold buffers. The hold repair pads only
to zero margin, so the worst hold sits just above zero. The other corners,
from OpenSTA on the clock-tree database, are setup +1,250 ps at BC and hold
+56 ps at WC. Output ports hold by at least 209 ps.

Not run: routing. There is no routed slack, DRC count or gate-level
simulation result.
