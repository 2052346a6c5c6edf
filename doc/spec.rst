=====================================
kudu-llrf digital core: specification
=====================================

.. contents::
   :depth: 2

1. Overview
===========

kudu-llrf is the digital core of a bench LLRF test set for superconducting
cavities. It holds a pulsed I/Q controller and a cavity emulator, and it runs
as an AXI4 master against shared memory. On each trigger it fetches a pulse
descriptor, latches it whole, streams the set-point, GAIN and FF tables just
in time, writes the captured drive u_k and field v_k back, writes a status
record and raises an interrupt.

The controller is the per-sample path of *Superconducting cavity driving with
FPGA controller*, section 4.1 and Fig. 3. The emulator is its
Eq. (3), the reduced cavity model seen by the controller.

One clock domain (``clk_i``, 500 MHz on ASAP7), one active-low asynchronous
reset (``rst_ni``). An internal divider makes one sample tick every
``SAMPLE_DIV`` cycles: with the default 500 that is one sample per microsecond,
four samples per period of the 250 kHz IF.

::

   trig_i ──[sync]──┐       cfg_i (sampled at trigger)
   interlock_i ─[sync]┤          │
                      ▼          ▼
                ┌───────────────────────┐ sample role, abort
                │ kudu_sequencer        ├────────────────────────────┐
                └──┬──────────┬─────────┘                            │
           start/  │          │ shadow / active descriptor           │
           result  │          │                                      │
             ┌─────▼───────┐  │                                      │
             │kudu_desc_   │  │                                      │
             │fetch        │  │                                      │
             └─────┬───────┘  │                                      │
   AXI4 ◄──► ┌─────▼───────┐ ┌▼──────────────┐ 16-entry  ┌───────────▼────────┐
   master    │kudu_axi_    │◄┤kudu_prefetch  ├──FIFO────►│ kudu_ctrl_path     ├─► dac_i_o/dac_q_o
             │master       │ └───────────────┘ SP,G,FF   │ C, -SP, GAIN, +FF, │   dac_update_o
             │             │ ┌───────────────┐ u_k, v_k  │ D, +u0, saturate   │
             │             │◄┤kudu_capture   │◄──────────┤                    │
             └─────────────┘ │(capture+status│           └───▲────────┬───────┘
                             └───────────────┘     (I, Q)    │        │ u'_k
   adc_data_i ─┐  ┌──────┐  ┌─────────────────┐              │  ┌─────▼───────────┐ ◄ ext_drive_*_i
               ├─►│IF mux├─►│kudu_iq_detector ├──────────────┘  │ kudu_emulator   │─► emu_if_o
   emulator IF ┘  └──────┘  └─────────────────┘                 │ + kudu_detuning │─► emu_v_*_o
        ▲                                                       └───────┬─────────┘
        └───────────────────────────────────────────────────────────────┘
   kudu_sample_timer ─► tick, pre-tick, IF phase, adc_strobe_o

2. Parameters
=============

======================  ========  =============================  ======================================
parameter               default   legal range                    notes
======================  ========  =============================  ======================================
``DATA_W``              18        18                             ADC, DAC, tables (units: 16 to 18)
``STATE_W``             32        ``DATA_W`` + 2 to 32           emulator state; tested at 32 and 24;
                                                                 the accuracy of 6.4 and 6.7 holds at
                                                                 32 only; narrower states stall in
                                                                 decay at 0.5/ω½T state LSB
``AXI_DW``              64        64                             the memory layouts are 64-bit words
``MAX_SAMPLES``         4096      16 to 65535                    fill + flattop + decay
``SAMPLE_DIV``          500       128 to 65535                   clock cycles per sample
``AXI_AW``              32        13 to 32                       descriptor addresses are 32-bit
``AXI_IW``              4         1 to 8                         one ID per direction (ID 0)
``BURST_LEN``           8         2 to 16                        beats per burst at most (capture: 8)
``axi_req_t``           kudu_pkg  type                           checked against the widths
``axi_rsp_t``           kudu_pkg  type                           checked against the widths
======================  ========  =============================  ======================================

Every range is checked at elaboration; an illegal value stops elaboration.
``SAMPLE_DIV`` of at least 128 leaves room for the controller latency (at most
32 cycles) plus the emulator update (at most 64 cycles) plus the active-set
load, inside one sample. The number-format ranges of section 6 meet the
requirements at ``DATA_W`` = 18 only (at 16, GAIN's resolution would be
1/128), so the top accepts 18; the datapath units are written for 16 to 18.

3. Ports of ``kudu_llrf``
=========================

===================  ===  =============  ===============================================================
port                 dir  width          meaning
===================  ===  =============  ===============================================================
``clk_i``            in   1              clock, 500 MHz
``rst_ni``           in   1              reset, active low: asserted asynchronously, released
                                            synchronously to ``clk_i``
``cfg_i``            in   ``cfg_t``      configuration, sampled at each accepted trigger
``trig_i``           in   1              pulse trigger, asynchronous, rising edge
``interlock_i``      in   1              interlock, asynchronous, level (high = trip)
``adc_strobe_o``     out  1              sample tick; ``adc_data_i`` is taken ``adc_delay`` cycles later
``adc_data_i``       in   ``DATA_W``     IF sample, signed, synchronous to ``clk_i``
``dac_update_o``     out  1              DAC strobe; ``dac_*_o`` hold the new value from this cycle
``dac_i_o``          out  ``DATA_W``     drive to the vector modulator, I
``dac_q_o``          out  ``DATA_W``     drive to the vector modulator, Q
``ext_drive_i_i``    in   ``DATA_W``     external drive into the emulator, I, taken at ``dac_update_o``
``ext_drive_q_i``    in   ``DATA_W``     external drive into the emulator, Q
``emu_if_o``         out  ``DATA_W``     emulator IF sample for the coming tick
``emu_v_valid_o``    out  1              emulator update finished (one cycle)
``emu_v_i_o``        out  ``DATA_W``     emulator field v_k rounded, I
``emu_v_q_o``        out  ``DATA_W``     emulator field v_k rounded, Q
``axi_req_o``        out  ``axi_req_t``  AXI4 master request channels
``axi_rsp_i``        in   ``axi_rsp_t``  AXI4 master response channels
``irq_o``            out  1              end-of-pulse interrupt, level
``irq_ack_i``        in   1              sampled high at a clock edge, clears ``irq_o`` at that edge;
                                            loses to a completion at the same edge (8.1)
``busy_o``           out  1              sequencer not idle
``phase_o``          out  ``phase_e``    sequencer phase
``status_o``         out  ``status_t``   last pulse's status record and status-write outcome (5.4)
``mon_valid_o``      out  1              monitor sample valid (one cycle, section 6.9)
``mon_u_i_o``        out  ``DATA_W``     monitor: u_k, the DAC value of the update, I
``mon_u_q_o``        out  ``DATA_W``     monitor: u_k, Q
``mon_v_i_o``        out  ``DATA_W``     monitor: v_k, the calibrated field y_k, I
``mon_v_q_o``        out  ``DATA_W``     monitor: v_k, Q
``mon_index_o``      out  16             monitor: sample index k
``mon_phase_o``      out  2              monitor: 1 fill, 2 flattop, 3 decay
``mon_first_o``      out  1              monitor: k = 0
``mon_last_o``       out  1              monitor: k = n_all − 1
===================  ===  =============  ===============================================================

``trig_i`` and ``interlock_i`` are the only asynchronous data inputs; each
passes a two-flop synchronizer. No unit synchronizes the release of
``rst_ni``: the constraints time it as a data input. ``adc_data_i``,
``ext_drive_*_i`` and ``irq_ack_i`` are synchronous to ``clk_i``: the
converter interface retimes them outside the block. All outputs come from
flops.

Outputs in reset. While ``rst_ni`` is low every output below holds its reset
value, set asynchronously, and keeps it after the release until the block next
drives it:

- ``adc_strobe_o``, ``dac_update_o``, ``emu_v_valid_o``, ``mon_valid_o``,
  ``irq_o`` and ``busy_o`` low; ``phase_o`` idle;
- ``dac_i_o`` and ``dac_q_o`` zero (drive zero, 8.2);
- ``emu_if_o``, ``emu_v_i_o`` and ``emu_v_q_o`` zero. The emulator restarts
  from zero state (6.4) and these three change only in the cycle of
  ``emu_v_valid_o`` (6.6), so they read zero from the reset until the
  emulator's first update after the release;
- ``status_o`` zero, ``written`` and ``wr_err`` included (5.4);
- ``mon_u_*_o``, ``mon_v_*_o``, ``mon_index_o``, ``mon_phase_o``,
  ``mon_first_o`` and ``mon_last_o`` zero; they change only with
  ``mon_valid_o`` (6.9);
- on ``axi_req_o``, ARVALID, AWVALID and WVALID low, as AXI requires. Its
  other request fields carry no meaning while their channel's VALID is low,
  and BREADY and RREADY may take either value in reset.

4. Configuration struct ``cfg_t``
=================================

``cfg_i`` holds the quasi-static settings. It is sampled once, at an accepted
trigger; a change mid-pulse takes effect on the next pulse.

===============  =====  ===========================================================
field            bits   meaning
===============  =====  ===========================================================
``enable``       1      accept triggers
``irq_en``       1      raise ``irq_o`` at the end of each pulse
``desc_addr``    32     descriptor address, 128-byte aligned, below 2^AXI_AW
``start_delay``  16     sample ticks from trigger to first sample (0 acts as 1)
``rd_cache``     4      ARCACHE of every read
``rd_prot``      3      ARPROT of every read
``wr_cache``     4      AWCACHE of every write
``wr_prot``      3      AWPROT of every write
``adc_delay``    4      cycles from ``adc_strobe_o`` to the cycle ``adc_data_i`` is
                        taken, 0 to 14 (15 acts as 14)
===============  =====  ===========================================================

``adc_delay`` covers a converter's pipeline latency or a vector-sum combiner in
front of the block. Sampled at the trigger like the rest, it takes effect at
the active-set load before the pulse's first sample, together with the
descriptor, and holds until the next load (0 after reset): no capture strobe is
in flight then, so no sample is taken twice or lost. The whole controller
schedule of 6.3 counts from the capture cycle, so strobe to DAC is
18 + ``adc_delay`` cycles, at most 32.

5. Memory layouts
=================

All memory structures are little-endian 64-bit words. A complex value sits in
one word: real (I) part in bits [31:0], imaginary (Q) part in bits [63:32].
Fields of ``DATA_W`` bits use the low ``DATA_W`` bits of their 32-bit lane,
two's complement; the lane's upper bits are ignored on read and are the sign
extension on write.

5.1 Descriptor
--------------

16 words, 128 bytes, at a 128-byte aligned address, read as one 16-beat INCR
burst.

=====  =========  ============  ==================================================
word   bits       field         format
=====  =========  ============  ==================================================
0      [31:0]     tag           any value; equal to word 15 when whole
0      [32]       fb_en         feedback on: set-point and GAIN tables used
0      [33]       ff_en         feed-forward on: FF table used
0      [34]       cap_en        capture u_k and v_k
0      [35]       det_emu       detector input: 0 ADC pins, 1 emulator
0      [36]       emu_ext       emulator drive: 0 controller DAC, 1 ext_drive pins
0      [37]       pole_exact    emulator pole: 0 first-order (6.4), 1 exact (6.7)
1      [15:0]     fill_len      samples, unsigned
1      [31:16]    flat_len      samples, unsigned
1      [47:32]    decay_len     samples, unsigned
2      [31:0]     sp_base       byte address, 8-byte aligned
2      [63:32]    gain_base     byte address, 8-byte aligned
3      [31:0]     ff_base       byte address, 8-byte aligned
3      [63:32]    ucap_base     byte address, 8-byte aligned
4      [31:0]     vcap_base     byte address, 8-byte aligned
4      [63:32]    status_base   byte address, 32-byte aligned
5      complex    C             Q3.(DATA_W-3) per component
6      complex    D             Q3.(DATA_W-3) per component
7      complex    u0            Q1.(DATA_W-1) per component
8      [31:0]     F re          E format (32-bit, LSB 2^-34)
8      [63:32]    F im          E format
9      [31:0]     w_half_t      ω½T, E format, ≥ 0; a negative value runs through
                                the same arithmetic (6.4, 6.7), outside 6.7's
                                accuracy claim
9      [63:32]    detune_start  Δω_0·T, E format
10     [31:0]     fill_slope    per-sample detuning step in fill, LSB 2^-46
10     [63:32]    flat_slope    per-sample detuning step in flattop, LSB 2^-46
11     complex    ub            beam-loading phasor, Q1.(DATA_W-1)
12     [15:0]     ub_start      first sample index of the beam window
12     [31:16]    ub_len        beam window length in samples
13-14             reserved      ignored
15     [31:0]     tag           copy of word 0's tag
=====  =========  ============  ==================================================

Unused bits are reserved and ignored. ``kudu_pkg::desc_decode`` is the one
decoder of this map.

Host protocol for a rewrite at any time
  The host gives every version of a descriptor a new tag and writes it in this
  order: word 15 (new tag), then words 1 to 14, then word 0 (new tag), each
  write completing before the next starts. The block reads words 0 to 15 in
  ascending order, each word at the time its beat is returned, and accepts the
  descriptor only when the two tags are equal. If word 0 shows the old tag and
  word 15 still shows the old tag, the host had not begun the body when word
  15 was read, so every body word read is old. If word 0 shows the new tag, the
  whole rewrite had finished before word 0 was read. Any other mix shows
  unequal tags and the block reads again, up to three re-fetches. A rewrite
  therefore never yields mixed settings, even during the fetch.

5.2 Tables
----------

Three tables, each ``fill_len + flat_len`` words, one word per fill or flattop
sample in sample order. Word k holds the complex value for sample k.

========  ====================  ========================================
table     format                used when
========  ====================  ========================================
SP        Q1.(DATA_W-1)         ``fb_en``
GAIN      Q9.(DATA_W-9)         ``fb_en``
FF        Q1.(DATA_W-1)         ``ff_en``
========  ====================  ========================================

A table that is not used is neither fetched nor address-checked; its value
reads as zero in the datapath.

5.3 Capture buffers
-------------------

With ``cap_en``, every sample of fill, flattop and decay writes one word to the
u buffer and one to the v buffer, at ``base + 8·k``:

- u_k: the drive put on the DAC pins for sample k (zero in decay).
- v_k: the calibrated detected field C·x_k of sample k, the value compared with
  the set-point.

Each component is sign-extended to its 32-bit lane.

5.4 Status record
-----------------

Four words at ``status_base`` (32-byte aligned), written as one 4-beat INCR
burst after every capture write of the pulse has its response.

====  ========  ================  ================================================
word  bits      field             meaning
====  ========  ================  ================================================
0     [31:0]    tag               tag of the descriptor the pulse ran (or read)
0     [63:32]   pulse_count       accepted triggers since reset, this one included
1     [31:0]    flags             bits below
1     [47:32]   abort_index       first sample index suppressed by the abort
1     [63:48]   sat_count         fill/flattop samples with any drive saturation
2     [15:0]    ignored_trigs     triggers during this pulse, saturating;
                                  ``status_o``'s count may exceed the record's (8.1)
2     [31:16]   emu_sat_count     pulse samples whose emulator update clipped
2     [63:32]   reserved          written as zero
3     [31:0]    peak_drive_sq     peak of \|u_k\|², unsigned, LSB 2^-31 (6.8)
3     [63:32]   peak_field_sq     peak of \|y_k\|², unsigned, LSB 2^-31 (6.8)
====  ========  ================  ================================================

=====  ===============  =====================================================
bit    flag             set when
=====  ===============  =====================================================
0      done             the pulse ran to the end of decay without abort
1      skipped          the pulse never started (descriptor rejected)
2      aborted          the pulse started (or was waiting to) and was cut
3      addr_err         descriptor address misaligned or out of range
4      desc_bus_err     RRESP error on a descriptor beat
5      torn             tags unequal after the last re-fetch
6      len_err          lengths sum to zero or above MAX_SAMPLES
7      align_err        a used base address misaligned or beyond AXI_AW
8      late_start       not accepted and primed by the first sample
9      underrun         prefetch FIFO empty at a fill or flattop tick
10     rd_err           RRESP error on a table read
11     wr_err           BRESP error on a capture write
12     cap_overflow     capture FIFO full at a capture push
13     interlock        interlock seen in fetch … decay
14     trig_ignored     at least one trigger was ignored
15     saturated        ``sat_count`` is not zero
16     emu_state_sat    the emulator state clipped in a pulse sample's update
17     emu_out_sat      the emulator output or IF sample clipped in a pulse
                        sample's update
18–31  reserved         zero
=====  ===============  =====================================================

Flags are sticky within a pulse. After an abort only rd_err and wr_err (by
responses that drain) and trig_ignored with its count can still be added;
``sat_count`` includes the sample whose DAC load came before the abort;
``emu_sat_count`` and the emulator flags likewise include that sample's
emulator update, which ends after the abort. ``abort_index`` is zero unless
aborted is set. The statistics of 6.8 (emu_sat_count, both emulator flags and
both peaks) are zero for a pulse that never ran a sample. ``status_o`` holds
the record of the last pulse together with ``written`` (the record was written
and answered OKAY) and ``wr_err`` (the status write was answered with an
error); it is zero after reset. Its ignored_trigs and trig_ignored also count
the triggers of the status and done phases (8.1).

6. Number formats and arithmetic
================================

Notation: Qm.n is a two's complement number of m + n bits, m of them integer
bits including the sign, LSB 2^-n. Every rounding is *round half up*:
``round(x, s) = (x + 2^(s-1)) >> s`` with an arithmetic shift (floor), done on
the exact integer. Every saturation clamps to the two's complement range of
the target width and sets a saturation flag; nothing wraps. Products and sums
before a rounding point are exact. ``kudu_round_sat`` is the one
implementation of round-then-saturate; ``kudu_mul`` the one multiplier.

With ``N = DATA_W``:

===================  =============  ==========================  ==================================
quantity             format         range                       resolution at N = 18
===================  =============  ==========================  ==================================
IF sample, I, Q,     Q1.(N-1)       [-1, 1)                     2^-17
SP, FF, u0, ub,
drive, v output
C, D                 Q3.(N-3)       [-4, 4)                     2^-15
GAIN                 Q9.(N-9)       [-256, 256)                 2^-9 (1/512)
ω½T, F, Δω·T         E: 32-bit,     [-2^-3, 2^-3)               2^-34
                     LSB 2^-34
detuning slope       32-bit,        ±2^-15 per sample           2^-46 per sample
                     LSB 2^-46
detuning accum.      48-bit,        [-2^-3, 2^-3)               2^-50
                     LSB 2^-50
emulator state       Q2.(S-2),      [-2, 2)                     2^-30 at S = 32
                     S = STATE_W
exact pole datapath  Q2.38,         [-2, 2)                     2^-38
                     40-bit
squared magnitude    32-bit         [0, 2)                      2^-31
peaks                unsigned
===================  =============  ==========================  ==================================

Requirement check at N = 18 and T = 1 µs: GAIN reaches ±255.99 at 1/512; C and
D reach magnitude 2 with margin; the TESLA ω½T = 2π·217 Hz·1 µs =
1.3635·10⁻³ is 23,423,913 LSB of 2^-34, that is 24.5 significant bits; F =
10⁻⁴ is 1,717,987 LSB, 20.7 significant bits; Δω·T covers ±2^-3 (±19.9 kHz of
detuning); a slope of 0.01 Hz/ms is 2π·10⁻¹¹ per sample, 4,421 LSB of 2^-46;
the largest slope is 4,857 Hz/ms.

6.1 Sample timer and IF phase
-----------------------------

A tick starts each sample. The first tick comes at the SAMPLE_DIV-th clock
edge after the reset release and has IF phase 0; each following tick advances
the phase by one, modulo 4. The phase counter is free running and is never
reset by a pulse. ``adc_strobe_o`` is the tick.
``pre_tick`` is the cycle before each tick.

6.2 IF mux and I/Q detector
---------------------------

At each tick the IF mux registers x_n: ``adc_data_i`` when the active
descriptor's ``det_emu`` is 0, else the emulator's IF sample. With IF phase p of
sample n, the detector forms (I, Q) from the newest two samples, x_n and
x_(n-1):

=====  ===================  ===================
p      I                    Q
=====  ===================  ===================
0      x_n                  x_(n-1)
1      x_(n-1)              −x_n
2      −x_n                 −x_(n-1)
3      −x_(n-1)             x_n
=====  ===================  ===================

Negation saturates: −(−2^(N-1)) gives 2^(N-1) − 1. This is the exact inverse
of the up-conversion of 6.6 for a constant phasor: an IF signal
x_n = I·cos(nπ/2) − Q·sin(nπ/2) gives back (I, Q). The detector runs at every
tick, in and between pulses; its history is x_(n-1) whatever pulse it came
from.

6.3 Controller path
-------------------

Per sample, from the detector output x = (I, Q) and the table entry
(SP, GAIN, FF) of this sample:

============  ======================================================  ================
step          integer operation (exact unless stated)                 result
============  ======================================================  ================
calibrate     y = sat_N(round(C·x, N−3)), complex product             Q1.(N-1)
error         e = sat_N(SP − y) when fb_en, else 0                    Q1.(N-1)
gain          g = round(GAIN·e, N−9)                                  exact, N+10 bits
feed-forward  w = sat_N(g + (ff_en ? FF : 0))                         Q1.(N-1)
input cal.    z = round(D·w, N−3)                                     exact, N+4 bits
offset        u' = sat_N(z + u0)                                      Q1.(N-1)
drive         DAC = drive_en ? u' : 0                                 Q1.(N-1)
============  ======================================================  ================

A complex product (a_r + i·a_i)(b_r + i·b_i) is formed exactly as
a_r·b_r − a_i·b_i and a_r·b_i + a_i·b_r before its rounding. Saturation
points, each per component: y, e, w, u'. The sample's saturation flag is the
OR of all eight; ``sat_count`` counts the fill and flattop samples (drive_en)
whose flag is set. With GAIN = ±250 and any error above 1/250 of full scale,
w clips to full scale; the drive is then sat(D·w + u0), clipped at full
scale where it exceeds it: it never wraps.

The path is a fixed pipeline around one shared complex multiplier
(``kudu_cmul``: four ``kudu_mul`` and one add stage, latency 3), used three
times per sample: for C, GAIN and D. No stage holds more than one partial
product of an 18×18 multiply or one add of at most 38 bits followed by a
saturation select. The latency from ``adc_strobe_o`` to ``dac_update_o`` is a
constant ``L_CTRL`` = 18 + ``adc_delay`` of at most 32 cycles, the same every
sample of a pulse.

Schedule (cycle 0 = the capture cycle, ``adc_delay`` cycles after the tick;
the table entry of the sample is taken at the tick itself and held; strobe to
DAC is ``L_CTRL`` = 18 + ``adc_delay``, measured as ``strobe_to_dac_cycles`` by
``unit_ctrl`` and every top-level run, at delays 0, 7 and 14 by
``top_adc_delay``):

=======  =================================================================
cycle    stage
=======  =================================================================
tick     table entry registered from the staging register (zero when
         nothing is popped)
0        IF mux registers x_k (``adc_data_i`` or the emulator's IF sample)
2        detector output; operands C, x registered
3–5      C·x in the shared multiplier
6        y = sat(round(C·x)): one 38-bit rounding add and a clip
7        e = sat(SP − y) (or 0); operands GAIN, e registered
8–10     GAIN·e
11       g = round(GAIN·e)
12       w = sat(g + FF); operands D, w registered
13–15    D·w
16       z = round(D·w)
17       DAC-load cycle (``pre_update``): u' = sat(z + u0), role taken
18       ``dac_update_o``
=======  =================================================================

Each use of the multiplier has its own operand register, so no operand select
sits in front of a partial product.

``drive_en`` is the sample role of 8.3, taken in the DAC-load cycle. When the
sequencer forces drive off (an abort, or ``interlock_i`` in any phase, 8.1),
the DAC outputs go to zero at once, not at the next update, and stay zero until
the next pulse's active-set load.

6.4 Emulator: Eq. (3) in the delta form
---------------------------------------

The emulator implements v_k = E_k·v_(k-1) + F·(u_k − ub_k), computed as

  v_k = v_(k-1) + (E_k − 1)·v_(k-1) + F·(u_k − ub_k)

so that the small (E_k − 1)·v term is formed at full precision instead of
being lost in a product with E_k. E_k − 1 = −A + iB, with two E-format
coefficients (A, B) per update that depend on the descriptor's pole form:

===========  ==============================  ===================================
pole form    E_k                             (A, B) of the update of sample k
===========  ==============================  ===================================
first-order  (1 − ω½T) + iΔω_kT (Eq. (3))    (ω½T, Δω_kT), every update
exact        exp(−ω½T)·(cos Δω_kT +          ``pole(ω½T, Δω_kT)`` of 6.7 for a
             i·sin Δω_kT) (Eq. (9))          pulse sample; held otherwise
===========  ==============================  ===================================

With S = STATE_W, SF = S − 2 state fraction bits, (Fr, Fi) = F (E format),
state (vr, vi) and er = ur − ubr, ei = ui − ubi (exact, N + 1 bits):

  Sr = vr·2^34 − A·vr − B·vi + (Fr·er − Fi·ei)·2^(SF−N+1)

  Si = vi·2^34 − A·vi + B·vr + (Fr·ei + Fi·er)·2^(SF−N+1)

  vr ← sat_S(round(Sr, 34)),   vi ← sat_S(round(Si, 34))

The first-order form is the arithmetic of every earlier release, bit for bit.

Sr and Si are exact integers with LSB 2^-(34+SF), at most STATE_W + 35 bits
wide. The
output to the IF mux and the monitor is v rounded to DATA_W:
``v_out = sat_N(round(v, SF − N + 1))``.

Saturation flags of an update, registered with ``v_valid_o`` and held until
the next update: ``state_sat`` when
either ``sat_S`` clipped, ``out_sat`` when either component of ``v_out``
clipped or the IF sample's negation (6.6) clipped; both are low from reset
until the first update. They feed the pulse statistics of 6.8.

Update schedule: the emulator takes u_k at sample k's DAC update and finishes
in 41 cycles (limit 64; measured as ``emu_update_cycles`` by
``unit_emulator``). It uses one pipelined 18×18 multiplier (``kudu_mul``):
every operand, the state and e = u − ub included, is sign-extended to 32 bits
and split into a signed upper and an unsigned lower 16-bit part, so each real
product is four partial products, 32 issues per update (cycles 1–32). The
72-bit accumulator runs in two 36-bit halves with a registered carry; it
starts at v·2^34 + 2^33, so the rounding by 34 is a bit select and only the
saturation to STATE_W remains. The state updates in cycle 38, the output
rounds in 39 and ``v_valid_o`` with the new ``v_*_o`` and ``if_o`` comes in
41. The emulator is busy in cycles 1–40.

Inputs per sample:

- drive u_k: the DAC value of sample k when ``emu_ext`` is 0, else
  ``ext_drive_*_i`` taken at the DAC update, in both cases zero unless the
  sample's ``drive_en`` is set (decay, between pulses and after an abort the
  emulator sees u = 0);
- beam ub_k: the descriptor's ub when the sample's ``beam`` role is set
  (sample index in [ub_start, ub_start + ub_len) of a running, not aborted
  pulse), else zero;
- (A, B) from the pole unit (6.7), which takes ω½T and the pole form from the
  active descriptor and Δω_kT from the detuning generator; F from the active
  descriptor.

State clear: the update of a pulse's first sample starts from v_(k-1) = 0, so
v_0 = F·(u_0 − ub_0) rounded. Between pulses the emulator keeps updating every
sample with u = 0 and ub = 0 on the last active parameters; after reset, all
zero, it stays at zero.

Guard bits. For the TESLA cavity (f½ ≈ 217 Hz, T = 1 µs) ω½T = 1.3635·10⁻³.
In decay each step subtracts ω½T·v, rounded to the state LSB. A state with the
output's own LSB (2^-17) stops decaying when ω½T·\|v\| falls below half an LSB,
at \|v\| ≈ 0.5/ω½T = 367 LSB (0.28 % of full scale), and its error against
double precision then grows to hundreds of LSB. With STATE_W = 32 the state LSB
is 2^-30, 2^13 times finer: the stall sits at 367 state LSB = 0.045 output LSB,
below the output's resolution. The model self-check ``decay_stall`` in
``make test`` (run ``model_selfcheck``) measures both cases: 366 LSB for the
19-bit state, none for 32 bits.

First-order decay against exp(−ω½kT). With u = 0 and no detuning the
first-order form decays as (1 − ω½T)^k, which equals the continuous
\|v_0\|·exp(−ω½kT) of the paper's Eq. (9) to first order only: the gap
\|v_0\|·(exp(−ω½kT) − (1 − ω½T)^k) peaks near k = 1/ω½T at about
\|v_0\|·ω½T/(2e): for TESLA (ω½T = 1.3635·10⁻³) 25 LSB of 18 bits for \|v_0\| at 0.77 of full scale, below
1 LSB for \|v_0\| under about 1,000 LSB. With detuning, \|E\| = ((1 − ω½T)² +
(Δω_kT)²)^½ grows above 1 − ω½T and passes exp(−ω½T) once \|Δω_kT\|
exceeds about ω½T, where the first-order decay turns slower than the
exponential; the gap exceeds its zero-detuning size beyond about √2·ω½T
(307 Hz for TESLA). Measured at 0.77
of full scale: +25.8 LSB at 0 Hz, −23.7 LSB at +300 Hz, −169.6 LSB at 600 Hz
(``model_selfcheck``). This is a property of the
first-order form, not an error: the emulator follows \|E\|^k within 1 LSB at
every amplitude (``unit_emulator``, ``model_selfcheck``). A decay that
follows exp(−ω½kT) uses the exact form; the host always programs the
physical ω½T.

6.5 Detuning generator
----------------------

The broken line of the reference paper (section 4.2): one slope in fill, one
in flattop, held in decay and between pulses. A 48-bit accumulator ``acc`` with
LSB 2^-50:

- at a pulse's first sample: acc = detune_start·2^16;
- at each later sample of the pulse: acc = sat_48(acc + slope·2^4), with the
  fill slope for a fill sample, the flattop slope for a flattop sample, no step
  for a decay sample;
- between pulses, and for samples suppressed by an abort, acc holds.

The emulator uses Δω_kT = floor(acc / 2^16), the E-format value (truncation,
at most one LSB of 2^-34 low). After reset acc = 0.

The generator steps in each sample's decision cycle (the controller's DAC-load
cycle, section 8.2) with the role taken there, so a suppressed sample never
steps it. Both candidate sums, acc + fill_slope·2^4 and acc + flat_slope·2^4,
are formed ahead in two-stage split adds (acc changes only at a step, the
slopes only at the active-set load), so the step itself is a select and
Δω_kT is valid in the next cycle, when the emulator takes it.

6.6 IF up-conversion
--------------------

The emulator's IF sample for tick n, with IF phase p of that tick, comes from
the latest output v_out = (vI, vQ), that of the sample before:

=====  ======================
p      IF sample
=====  ======================
0      vI
1      −vQ
2      −vI
3      vQ
=====  ======================

Negation saturates as in 6.2. The emulator recomputes its IF output after each
update, for the phase of the next tick, and holds it until then (``emu_if_o``).
``emu_v_i_o`` and ``emu_v_q_o`` likewise change only with ``emu_v_valid_o``
and hold the update's v_k until the next one.

6.7 Exact pole
--------------

In the exact form the emulator follows the reference paper's Eq. (9)
(section 3), the discrete solution of the continuous cavity:
\|v_k\| = \|v_(k-1)\|·exp(−ω½T) and φ_k = φ_(k-1) + Δω_kT with u = 0. The pole
unit ``kudu_pole`` forms E_k = exp(−ω½T)·(cos Δω_kT + i·sin Δω_kT) from the
same ω½T field and the detuning generator's Δω_kT, with shift-and-add
(CORDIC) iterations only: no multiplier.

Arithmetic. Every quantity is a 40-bit two's complement Q2.38 integer
(``kudu_pkg::PoleW``, ``PoleFrac``); ``>>>`` is an arithmetic shift right
(floor); σ = +1 when z ≥ 0, else −1; all adds are exact in 40 bits.

1. Once per pulse, from the active ω½T = a (E format, LSB 2^-34), hyperbolic
   iterations give r = exp(−a)/K_c:

   x = X0, y = 0, z = −a·2^4; for each step s = 0 … 35 with shift
   i = ``PoleHypShift[s]`` (3, 4, 4, 5, …, 13, 13, 14, …, 36):

     x ← x + σ·(y >>> i),  y ← y + σ·(x >>> i),  z ← z − σ·``PoleAtanh[s]``

   (x and y both from the values before the step); then r = x + y.

2. For each sample, with d = Δω_kT (E format), circular iterations rotate r:

   x = r, y = 0, z = d·2^4; for each step s = 0 … 33 with shift i = 3 + s:

     x ← x − σ·(y >>> i),  y ← y + σ·(x >>> i),  z ← z − σ·``PoleAtan[s]``

3. A = sat_32(2^34 − round(x, 4)), B = sat_32(round(y, 4)), with round and
   sat of section 6; then E_k = (1 − A·2^-34) + i·B·2^-34.

Constants (``kudu_pkg``): ``PoleAtanh[s]`` = round(atanh(2^-i)·2^38) for the
step's shift i, ``PoleAtan[s]`` = round(atan(2^-(3+s))·2^38),
``PoleX0`` = round(2^38/(K_h·K_c)) with K_h = Π sqrt(1 − 2^-2i) over the 36
hyperbolic steps and K_c = Π sqrt(1 + 2^-2i) over i = 3 … 36, so the gains of
both runs cancel in X0. The values are the formulas evaluated with 60 decimal
digits; IEEE double precision rounds every one of them the same way, no
value lying within 0.04 LSB of a rounding tie. The shifts start at 3
because \|a\| and \|d\| are below 2^-3: the hyperbolic steps from 3 sum to 0.31
and the circular ones to 0.25, so both converge over the whole E-format
range; shift 4 and 13 repeat, as hyperbolic convergence requires.

Accuracy. The residual angle after the last step is below atan(2^-36) <
2^-36. Each of the 70 steps drops less than 2^-38 in x and in y by the floor
of its shift, and the final rounding adds at most 2^-35 per component, so

  abs(\|E_k\| − exp(−ω½T)) ≤ 2^-36 + 70·2^-38·√2 + 2^-34.5 < 2^-31,
  abs(arg E_k − Δω_kT)    < 2^-31 rad,

over the whole range a ∈ [0, 2^-3), d ∈ [−2^-3, 2^-3). Evaluated on 3,000
random and all corner (a, d) pairs both errors stay below 2^-32: the worst
magnitude error is 2^-32.99 and the worst phase error 2^-33.47 (the model's
self-check ``pole_accuracy`` in ``model_selfcheck``). Over a MAX_SAMPLES decay
the magnitude error of E adds up to at most 4096·2^-31 = 2^-19 relative, 0.25
LSB of 18 bits at full scale, so the exact decay follows
\|v_0\|·exp(−ω½kT) within 1 LSB with the state and output roundings
(``unit_emulator_decay_exp``). The per-sample phase step of the state
follows Δω_kT within 2^-31 + 2^-30.5/\|v_k\| rad (the state rounding of 6.4 moves
v by at most 2^-30.5); seen on the 18-bit output the rounding of both outputs
adds 2^-17.5·(1/\|v_k\| + 1/\|v_(k-1)\|) to that bound.

Which (A, B) an update uses. For every update of a pulse sample (role
``active``, index k ≥ 0) of an exact-form pulse, (A, B) = pole(a, d_k), with
d_k the detuning generator's value after sample k's decision. Every other
update (between pulses, samples suppressed by an abort, a pulse that never
reached its first sample) keeps the (A, B) of the update before it. A
first-order pulse uses (a, d) at every update, as in 6.4. Since sample 0 starts
from v = 0, its (A, B) first matters at the next update: the unit may deliver
pole(a, d_0) as late as that.

Schedule. ``w_half_t_i`` and ``exact_i`` show the new active set from the
cycle after ``load_i``; r is formed from them after the active-set load; pole(a, d_k) must be ready by
the update of sample k ≥ 1 and stay stable through it; the emulator's update
still ends at most 64 cycles after the DAC update, and all of it works at
SAMPLE_DIV = 128 for every ``adc_delay``. d_k is known only at sample k's
decision, one cycle before its update, so the unit works a sample ahead: from
the role's ``next_slope`` and the detuning generator's candidate value for that
step it forms pole(a, d_(k+1)) in the idle cycles after sample k's decision,
and keeps pole(a, d_k) for a sample that does not step (decay, an abort).
At the first sample it forms both pole(a, d_0) and pole(a, d_0 + step).

A 40-bit add behind a variable shifter does not fit one 2 ns cycle at the slow
corner, so every iteration takes a shift cycle and an add cycle, and two runs
circulate in the two stages; step 0 of a run starts from y = 0 and enters the
add stage directly. After ``load_i`` (cycle 0):

========================  ========================================================
cycle                     event
========================  ========================================================
1                         hyperbolic step 0 in the add stage
2 + 2s                    add cycle of hyperbolic step s = 0 … 35
73                        r = x + y; E(d_0) enters the add stage and E(d_0 + step)
                          the shift stage
74 + 2s                   add cycle of step s = 0 … 33 of E(d_0); E(d_0 + step) one
                          cycle later
141, 142                  rounding; ready from 142 and 143
SAMPLE_DIV + 18 + D       sample 1's decision (D = ``adc_delay``; the load is the
                          pre-tick before sample 0): at least 146, so 3 cycles to
                          spare at SAMPLE_DIV = 128, D = 0
========================  ========================================================

After the decision of sample k ≥ 1 (cycle 0):

========================  ========================================================
cycle                     event
========================  ========================================================
1                         ``coef_a_o``, ``coef_b_o`` = pole(a, d_k): the look-ahead
                          result, or held
3                         the look-ahead run E(d_k + step of sample k + 1) enters
                          (the detuning candidates have settled)
4 + 2s                    add cycle of step s = 0 … 33
71, 72                    rounding; ready from 72, long before the next decision
                          (at least 128 cycles later)
========================  ========================================================

Sample 0's own update keeps the previous (A, B) (its state starts from zero);
pole(a, d_0) appears at the decision after sample 0. ``a_deadline`` asserts
that no decision finds its run unfinished. A first-order pulse passes
``w_half_t_i`` and ``dw_i`` through, and a register tracks them, so an exact
pulse after a first-order one holds the right values.

6.8 Pulse statistics
--------------------

``kudu_monitor`` keeps, per pulse, the figures of the status record's words 2
and 3. They clear when ``busy_o`` rises (an accepted trigger) and cover the
pulse samples only: the updates whose role has ``active``.

=================  =====================================================================
figure             definition
=================  =====================================================================
peak_drive_sq      max over pulse samples of min(2^32 − 1, floor((u_I² + u_Q²)/2^3)),
                   u the DAC value of the update (u_I, u_Q in Q1.(N−1), N = 18: the
                   squares' LSB is 2^-34, so the result's LSB is 2^-31)
peak_field_sq      the same for y, the calibrated field of the update
emu_sat_count      pulse samples whose emulator update set ``state_sat`` or ``out_sat``
                   (6.4), saturating at 2^16 − 1
emu_state_sat,     sticky: any pulse sample's update set ``state_sat`` / ``out_sat``
emu_out_sat
=================  =====================================================================

The four squares go one after another through one shared ``kudu_mul`` (one
18×18 product per stage); the peaks are final 7 cycles after the DAC update.
The emulator's flags for sample k come with ``v_valid_o``, up to 64 cycles
after the DAC update, so the drain (8.1) waits for ``kudu_monitor``'s
``idle_o``, which is low from the cycle of a pulse sample's ``dac_update_i``
until its squares and its emulator flags are in: no result of a pulse sample
is still on its way when the record is frozen.

6.9 Monitor port
----------------

A per-sample stream for companion blocks (vector sum, identification,
interlock), registered in ``kudu_monitor``:

- ``mon_valid_o`` is high for one cycle, the cycle after ``dac_update_o``, for
  every pulse sample (fill, flattop and decay samples of a running pulse that
  is not aborted); never between pulses or for a sample suppressed by an abort.
- ``mon_u_*_o``: the DAC value of that update (zero in decay);
  ``mon_v_*_o``: the controller's calibrated field y_k of that sample, from the
  ADC pins or the emulator as ``det_emu`` selects (the v_k of the capture);
  ``mon_index_o``: k; ``mon_phase_o``: 1 fill, 2 flattop, 3 decay
  (``kudu_pkg::MonFill`` …); ``mon_first_o``: k = 0; ``mon_last_o``:
  k = n_all − 1.
- The outputs hold between valids. An aborted pulse ends its stream without a
  last mark; ``busy_o`` and ``phase_o`` tell a companion that it is over.


7. Sample timeline
==================

Cycle 0 is the tick of sample k; D = ``adc_delay``; L = L_CTRL = 18 + D.

::

   cycle:     0     1     2   ...   L    L+1  ...  ≤L+64   ...  DIV-1   DIV
   tick       ▔▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁ ▔
   pre_tick   ▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▁▔▔▔▔▔ ▁
   x_k reg    ══X═══════════════════════════════════════════════════════ X
   role       ══X═════════════════════════════════════════════════════════ X
   FIFO pop   ▔ (fill, flattop)
   detector        ══X══ (I,Q)_k
   ctrl path             ══════════╗
   dac_update                      ▔    (DAC pins = u'_k, capture push)
   emulator                        ═══════════════╗
   emu_v_valid                                    ▔  (v_k, emu_if_o for k+1)
   active load                                                ▔ (before sample 0)

- cycle 0: ``adc_strobe_o``; the sequencer updates the sample role; a fill or
  flattop sample pops its table entry from the staging register, which refills
  from the FIFO head (section 9).
- cycle D: the IF mux registers x_k (``adc_data_i`` or the emulator's IF
  sample); the controller's schedule (6.3) counts from here.
- cycle L − 1: the decision cycle: the controller takes the role; the detuning
  generator steps; the pole unit selects (A, B).
- cycle L: ``dac_update_o``; the capture FIFO takes (u_k, v_k) when the role has
  ``capture``; the emulator takes u_k.
- cycle L + 1: the monitor port shows sample k (6.9).
- by cycle L + 64: the emulator's v_k, its monitor strobe and the IF sample for
  tick k+1.
- cycle SAMPLE_DIV − 1 (pre-tick): before a pulse's first sample the shadow
  descriptor is copied whole into the active set, so sample 0 and everything
  after it, including the IF mux select, runs on the new settings and nothing
  before it does.

8. Pulse life cycle
===================

8.1 Phases
----------

::

   idle ─trigger─► fetch ──accepted──► wait-start ──first tick──► fill ─► flattop ─► decay ─┐
     ▲              │ torn: re-fetch (≤ 3)   │ not primed / not accepted:                   │
     │              │                        │ abort (late start)                            ▼
     │              └ rejected ─────────────────────── skip ────────────────────────────► drain
     │                                                                                      │
     │   any of fetch … decay: underrun, bus error, capture overflow, interlock → abort ───►│
     │                                                                                      ▼
     └──────────────────────────────── done (irq) ◄──────────────── status ◄───────────────┘

- A trigger is a synchronized rising edge of ``trig_i``. The edge detector
  resets high: a level that is high at the reset release is no edge, and a
  pulse needs ``trig_i`` seen low and then high again, each at a clock edge
  after the release: a rise between the release and the next edge is no
  trigger. In idle with
  ``cfg_i.enable`` set a trigger samples ``cfg_i``, counts the pulse and
  starts it; in any other phase it is ignored and counted in this pulse's
  ``ignored_trigs``. Triggers in idle with enable clear are dropped.
- At the trigger the descriptor address is checked (128-byte aligned, below
  2^AXI_AW); a bad one skips the pulse with addr_err.
- Fetch: one 16-beat burst; on equal tags the descriptor is validated and, if
  valid, accepted into the shadow set; the prefetch starts at once.
- Wait-start: the first sample is the ``start_delay``-th tick after the
  trigger's synchronized edge (ticks in the edge's own cycle do not count).
  At the pre-tick before it the sequencer checks that the descriptor is
  accepted and the prefetch is primed (17 entries: the staging register and
  16 in the FIFO, or all the pulse's table entries if fewer). If so it loads
  the active set (and the sampled ``adc_delay``); else the pulse aborts with
  late_start and abort_index 0.
- Fill, flattop, decay: ``fill_len``, ``flat_len``, ``decay_len`` samples; a
  zero-length phase is passed over. Sample index k runs from 0 at the first
  sample through the end of decay.
- Drain: after the last sample's DAC update (normal end) the capture writer
  writes out its remainder; after an abort the block issues no new request,
  takes every outstanding R beat and B response and completes every W burst
  already started, discarding capture data not yet in a burst.
- Status: the status record is written when its address is valid (not for
  addr_err, desc_bus_err, torn, nor when align_err came from the status
  address itself, nor for a pulse cut before acceptance). ``status_o`` is
  updated in every case.
- Done: ``irq_o`` rises (if ``irq_en`` was set at the trigger) after the status
  write's response, or at once when no status write was made. It stays high
  until ``irq_ack_i``: an ack sampled high at a clock edge clears ``irq_o`` at
  that edge; an ack sampled at the edge that enters done loses to that
  completion, and a later one clears it. The sequencer returns to idle in the
  next cycle and can take a new trigger while ``irq_o`` is still high.

Sequencer timing (E is the cycle the synchronized trigger edge is seen):

==============  ===============================  ===============================================
phase           entry                            exit
==============  ===============================  ===============================================
idle            reset; one cycle after done      trigger with enable: fetch (fetch start at E+1,
                                                 ARVALID at E+3); bad address: drain (skip);
                                                 the first sample's pre-tick is E itself
                                                 (start_delay ≤ 1, edge just before a tick):
                                                 drain (aborted, late_start, no read)
fetch           from idle                        accepted: wait-start (prefetch and capture
                                                 start next cycle); rejected: drain (skip);
                                                 interlock or late start: drain (abort)
wait-start      accepted                         tick after the active-set load: the first
                                                 non-empty of fill, flattop, decay; abort: drain
fill, flattop,  at the tick of the kind's first  the last sample's DAC update: drain (normal);
decay           sample                           abort cause: drain
drain           as above                         read side, write side, capture and
                                                 ``kudu_monitor`` idle, and no fetch pending,
                                                 two cycles in a row: status; an overflow of
                                                 the last sample's push aborts here
status          from drain                       no write: next cycle; else in cycle h + 3, h
                                                 the cycle of the status write's B handshake
done            irq set on entry; status_o       next cycle: idle
                updated
==============  ===============================  ===============================================

- An abort cause seen in cycle c clears the role at c+1 and raises
  ``force_zero`` at c+2; the DAC is zero at c+3. The cycle each cause is seen
  in is fixed, so a model predicts abort_index from the bus event alone:

  ===========================  ==================================================
  cause                        seen by the sequencer in cycle
  ===========================  ==================================================
  RRESP error on a table beat  h + 2, h the cycle of the R beat's handshake
  BRESP error on a capture     h + 2, h the cycle of the B handshake
  burst
  capture overflow             u + 1, u the ``dac_update_o`` cycle whose push
                               found the capture FIFO full; for the last
                               sample's push that is in the drain after the
                               normal end (abort_index n_all)
  underrun                     the tick of the fill or flattop sample whose
                               staging register is empty
  interlock                    p + 2, p the first cycle ``interlock_i`` is high
                               at a clock edge (the two-flop synchronizer)
  late start                   the pre-tick before the first sample
  ===========================  ==================================================

  With the decision cycle of sample k at t_k + L − 1 (t_k its tick), a cause
  seen in cycle c gives abort_index = the smallest k with c < t_k + L − 1,
  at most n_all; an underrun at sample k gives k. From the ``interlock_i`` pin
  that is 5 cycles including the synchronizer (measured as
  ``interlock_to_zero_cycles`` by ``top_errors``).
- An abort during the fetch lets the burst finish; the fetch then strobes its
  done once with an empty result, and the drain waits for that strobe. Beats
  after the abort are not written, so the shadow (the decode of the beat
  buffer) does not move after the abort: it holds the words that landed
  before it. A cause seen after the descriptor's last beat and before its
  acceptance wins: the pulse aborts, the fetch result (a rejection too) is
  discarded, and no record is written.
- A cause seen in the load cycle itself (the pre-tick before sample 0)
  cancels the load: the old active set stays, as for any abort before it.
- The shadow is loaded at every completed fetch, rejected ones included, so a
  status record carries the tag actually read (0 for addr_err and for a late
  start at the trigger, which reads nothing). The tag of a pulse cut before
  acceptance (interlock or late start during the fetch) is free; such a pulse
  updates ``status_o`` only.
- The pre-tick check needs acceptance at least two cycles before the pre-tick;
  later is a late start.
- The record is written only when the fetch ended with equal tags, no bus error
  and ``status_ok``.
- The record is frozen when the drain ends. Triggers in status and done are
  ignored and counted into ``status_o``, not into the frozen record:
  ``status_o`` is loaded at the status exit with the count including the
  status-phase triggers, and updated again in the done cycle (a trigger edge
  seen in the done cycle shows in ``status_o`` one cycle after done, in idle).
  So ``status_o`` may show more ignored triggers than the record in memory,
  with trig_ignored set where the record has it clear. The next pulse's count
  starts from zero.
- ``force_zero`` is high from reset until the first active-set load.
- ``interlock_i`` forces the drive to zero in every phase: the synchronized
  level seen in cycle c (p + 2 above) raises ``force_zero`` at c + 2, and the
  DAC is zero at c + 3, as in fetch … decay. Outside fetch … decay it sets no
  flag and does not change the record, except when it is seen in the same
  cycle as the last push's overflow in the drain: that cycle's causes all set
  their flags. ``force_zero`` then holds until the
  next pulse's active-set load. So the last drive of a pulse that ended on a
  fill or flattop sample does not hold through a trip.
- Each DAC value holds for its sample period, as a sample-and-hold does. A
  pulse that ends on a fill or flattop sample (decay_len = 0) keeps that
  sample's drive on the DAC pins until the next sample's DAC update, which
  zeroes it, or until ``interlock_i`` forces it off; ``busy_o`` may already be
  low by then. ``top.sby``'s drive property is stated per sample for this
  reason: a DAC value is non-zero only if its DAC-load cycle fell in fill or
  flattop of a loaded, unaborted pulse.
- After a normal end the last sample's role holds until the next tick; nothing
  takes the role outside a DAC-load cycle.
- A BRESP error on a capture burst answered in the drain after a normal end
  only adds wr_err; done stays. No table read is outstanding after the last
  table sample, so no RRESP error comes then.
- A capture overflow seen in that drain (the last sample's push, at u + 1)
  aborts the pulse like any other cause: aborted and cap_overflow set, done
  cleared, abort_index = n_all. The abort levels rise as for any abort (no new
  requests, capture data not yet in a burst discarded), ``force_zero`` two
  cycles after the cause is seen, the DAC zero in the cycle after.
- An abort after the last sample's DAC-load cycle counts as aborted with
  abort_index = n_all.

8.2 Errors
----------

==============================  =================  =======================  ============  =====================  ===================
condition                       detected by        drive                    pulse         flags                  status written
==============================  =================  =======================  ============  =====================  ===================
descriptor address bad          sequencer          0                        skipped       skipped, addr_err      no (status_o only)
RRESP error, descriptor         descriptor fetch   0                        skipped       skipped, desc_bus_err  no
tags unequal after 3 re-reads   descriptor fetch   0                        skipped       skipped, torn          no
lengths sum 0 or > MAX_SAMPLES  descriptor fetch   0                        skipped       skipped, len_err       yes, if status ok
used address bad (8.4)          descriptor fetch   0                        skipped       skipped, align_err     yes, if status ok
not primed at first tick        sequencer          0                        aborted       aborted, late_start    yes, if accepted
FIFO empty at fill/flat tick    sequencer          0 from that sample       aborted       aborted, underrun      yes
RRESP error, table read         AXI master         0 at once                aborted       aborted, rd_err        yes
BRESP error, capture write      capture writer     0 at once                aborted       aborted, wr_err        yes
capture FIFO full at push       capture writer     0 at once                aborted       aborted, cap_overflow  yes
interlock_i asserted            sequencer          0 ≤ 4 cycles after sync  aborted       aborted, interlock     yes, if accepted
                                                   in any phase
trigger while not idle          sequencer          unchanged                unaffected    trig_ignored, count    yes
drive beyond full scale         controller path    saturated                continues     saturated, count       yes
BRESP error, status write       capture writer     0                        —             status_o.wr_err        —
==============================  =================  =======================  ============  =====================  ===================

When both len_err and align_err hold, both flags are set. Causes seen in the
same cycle all set their flags. A pulse whose status record is not written
still updates ``status_o`` and still raises the interrupt. The capture
overflow row holds for the last sample's push too, seen in the drain after the
normal end (abort_index n_all); a BRESP error on a capture write answered
there only adds wr_err (8.1). The interlock aborts and flags a pulse only in
fetch … decay (and in the cycle of the last push's overflow, with it); in
the other phases it forces the drive to zero and nothing else.

Abort index. The abort takes effect at once: every role bit but ``index``
(``active``, ``first``, ``slope``, ``drive_en``, ``capture``, ``beam``) clears
in the cycle after the sequencer sees the cause, and ``force_zero`` clears the DAC outputs in the cycle after
that. Each sample's fate is decided in one cycle, the controller's DAC-load
cycle (``pre_update``, the cycle before ``dac_update_o``): the controller takes
the role there and passes it on as ``upd_role``, and the DAC value, the capture
push, the emulator's drive and beam, and the saturation count all follow
``upd_role``. An abort seen by the sequencer before sample k's DAC-load cycle
suppresses sample k (abort_index = k); one seen in or after that cycle
suppresses from k + 1, and sample k's DAC value shows for the update and is
then forced to zero. An underrun at the tick of sample k gives k.

Reset in the middle of a pulse returns every unit to idle with drive zero; the
AXI memory side is reset with the block, as AXI requires. A ``trig_i`` level
that is high at the release starts no pulse (8.1).

8.3 Sample role
---------------

The sequencer updates a registered ``sample_role_t`` at each tick edge, for
the sample starting at that tick; it holds until the next tick:

============  ============================================================
field         set when
============  ============================================================
active        the sample is fill, flattop or decay of a pulse, not aborted
first         sample index 0 (with active)
last          sample index n_all − 1 (with active)
slope         SlopeFill in fill, SlopeFlat in flattop, else SlopeNone
next_slope    the slope sample index + 1 will have if the pulse runs on:
              SlopeFill, SlopeFlat, or SlopeNone when it is a decay sample
              or past the end (with active)
drive_en      fill or flattop, not aborted
capture       active and cap_en
beam          active and index in [ub_start, ub_start + ub_len)
index         sample index k
============  ============================================================

An abort clears every field but index at once.

8.4 Validation
--------------

With n_tab = fill_len + flat_len and n_all = n_tab + decay_len:

- len_err: n_all = 0 or n_all > MAX_SAMPLES.
- align_err: any used base not 8-byte aligned, or its buffer's last byte at or
  above 2^AXI_AW: SP and GAIN (n_tab words) when fb_en, FF (n_tab words) when
  ff_en, u and v capture (n_all words) when cap_en; or the status base not
  32-byte aligned or its record beyond 2^AXI_AW (then status_ok is clear).
  A used table with no entries (n_tab = 0) is checked for alignment and for
  a base above 2^AXI_AW, which only AXI_AW < 32 allows.

9. AXI4 subset and traffic
==========================

- INCR bursts only, AxSIZE = 3 (8 bytes), all write strobes set, ID 0 in both
  directions, AxLOCK = 0, AxQOS = 0, AxCACHE and AxPROT from ``cfg_i``.
- Table and capture bursts are at most BURST_LEN beats and never cross a 4 KB
  boundary. The descriptor and the status record are the exceptions to
  BURST_LEN: always one 16-beat and one 4-beat burst, each aligned to its size,
  so neither crosses 4 KB either.
- Responses come in order per direction; R beats are steered by an in-order
  queue recording which client and stream each burst belongs to.
- RREADY and BREADY are always high. A read burst is issued only when its
  beats have space reserved in the prefetch FIFO (or the descriptor buffer),
  so no R beat ever waits.
- A write burst's AW is issued only when all its data is in the capture FIFO;
  W beats follow without gaps in data availability. The master takes a burst's
  W data only after it has accepted the burst's AW request; on the bus WVALID
  may rise with AWVALID, before the AW handshake, as AXI4 allows.
- A client may withdraw a request the master has not yet accepted (the
  prefetch and capture do so on abort); the master latches only on acceptance.
- At most 4 read bursts and 4 write bursts are outstanding.
- Per sample: three table words in (24 bytes) and two capture words out (16
  bytes), 40 bytes against about 4,000 bytes of bus capacity per microsecond.
  At 1 % bus load burst efficiency does not matter, so both FIFOs are kept
  as near their ideal level as possible:

  ============  ==========================================================
  unit          burst rule
  ============  ==========================================================
  prefetch      per stream, round-robin; length min(BURST_LEN, free slots,
                entries still to read, beats to the 4 KB page end); a slot is
                reserved from issue until its entry is popped
  capture       as soon as one sample is waiting: length min(BURST_LEN,
                half the capture FIFO (8), samples waiting, beats to the 4 KB
                end of the u and of the v buffer), so the next burst's samples
                collect while one is written; the u burst, then the v burst of
                the same samples, then those entries are freed
  ============  ==========================================================

  In steady state both run one-beat bursts; after a stall they catch up with
  full ones. The prefetch FIFO is then full (16 entries) and the capture FIFO
  nearly empty whenever a stall begins. The target is a 16 µs stall on either
  side, at every phase of the stall against the tick.
- Staging register. The prefetch hands the controller its entry from a
  staging register in front of the FIFO. At the tick of sample k the
  controller takes entry k from it and the FIFO head (entry k+1) moves in at
  once; when the FIFO is empty then, the register refills as soon as the
  entry lands, and a fill or flattop tick that finds the register empty is an
  underrun. The slot entry k+1 leaves is freed at sample k's tick, so its
  refill is asked for one sample earlier than without the register: a read
  stall that starts just after a tick, with that refill still in flight,
  still finds entries k+1 … k+16 landed, which covers 16 µs at SAMPLE_DIV =
  500 whatever its phase (``unit_prefetch_stall16``, ``top_stall``).
- Capture FIFO. It holds 17 samples, each from its push until the AXI master
  takes its v burst's last W beat from the capture writer (into the master's
  two-entry W stage, so up to two beats before that beat's handshake on the
  bus); a push that finds 17 held overflows. A write stall
  that starts just after a push holds that sample before its AW can go out,
  so the 16 pushes of a 16 µs stall need room for 17. A burst's length is
  fixed when the writer starts it, right after the previous v burst; its AW
  may then wait for the four-outstanding limit. The status write is honoured
  while ``abort`` is still high.
- The prefetch and capture take ``start`` only with nothing of the previous
  pulse in flight; the sequencer starts a pulse only from idle, after a drain.
- ``stat_req`` is a one-cycle strobe; the capture unit writes the record only
  when its FIFO is empty and no capture burst is outstanding.

10. Unit interfaces
===================

All units but the unreset arithmetic and storage wrappers (``kudu_mul``,
``kudu_storage``, ``kudu_round_sat``) take ``clk_i`` and ``rst_ni``
(asynchronous, active low). Strobes are
one cycle wide. Control flops are reset; datapath flops may go unreset where a
reset valid qualifies them. ``N`` is ``DATA_W``, ``A`` is ``AXI_AW``. Signed
data ports are ``logic signed``. The lists below are the contract between
units; the top level wires exactly these.

Arithmetic and storage
----------------------

::

  kudu_round_sat #(IN_W, SHIFT, OUT_W)   in_i[IN_W] -> out_o[OUT_W], sat_o   (combinational)
  kudu_mul #(A_W, B_W)                   a_i, b_i -> p_o[A_W+B_W]            (latency 2, no reset)
  kudu_cmul #(A_W, B_W)                  valid_i, a_re_i, a_im_i, b_re_i, b_im_i
                                         -> valid_o, p_re_o, p_im_o [A_W+B_W+1] (latency 3, exact)
  kudu_sync #(WIDTH, RESET_VALUE)        d_i[WIDTH] -> q_o[WIDTH]            (two flops)
  kudu_storage #(WIDTH, DEPTH)           we_i, waddr_i, wdata_i, raddr_i -> rdata_o (comb. read)
  kudu_fifo #(WIDTH, DEPTH)              flush_i, push_i, data_i[WIDTH], pop_i
                                         -> full_o, empty_o, data_o (head), count_o[$clog2(DEPTH+1)]

Datapath
--------

::

  kudu_sample_timer #(SAMPLE_DIV)
    in  adc_delay_i[4]                                   the active delay (values above 14 act as 14)
    out tick_o, pre_tick_o, if_phase_o[2]
    out capture_o                                        adc_delay_i cycles after tick_o (with it at 0);
                                                         adc_delay_i is the value shown in the tick
                                                         cycle and holds through the capture (the
                                                         sequencer moves it at the pre-tick edge)

  kudu_iq_detector #(DATA_W)
    in  valid_i, x_i[N], phase_i[2]
    out valid_o, i_o[N], q_o[N]                          (latency 1)

  kudu_ctrl_path #(DATA_W)
    in  tick_i                                           sample start: table entry taken
    in  capture_i                                        cycle 0 of the schedule (6.3)
    in  tab_pop_i, tab_sp_re_i[N], tab_sp_im_i[N],       entry taken at the tick when popped
        tab_gain_re_i[N], tab_gain_im_i[N], tab_ff_re_i[N], tab_ff_im_i[N]
    in  det_valid_i, det_i_i[N], det_q_i[N]              detector output
    in  fb_en_i, ff_en_i, c_re_i[N], c_im_i[N], d_re_i[N], d_im_i[N], u0_re_i[N], u0_im_i[N]
    in  role_i (sample_role_t)                           taken in the DAC-load cycle
    in  force_zero_i                                     level: DAC outputs zero at once
    out pre_update_o                                     the DAC-load cycle, one before dac_update_o
    out dac_update_o, dac_i_o[N], dac_q_o[N]
    out upd_role_o (sample_role_t)                       role taken at the load, valid with dac_update_o
    out y_i_o[N], y_q_o[N]                               valid with dac_update_o
    out sat_o                                            with dac_update_o: saturated and drive_en

  kudu_detuning
    in  sample_i                                         the decision cycle (controller's pre_update_o)
    in  first_i, slope_i (slope_sel_e)                   the role's, taken with sample_i
    in  start_i[32], fill_slope_i[32], flat_slope_i[32]
    out dw_o[32]
    out dw_fill_o[32], dw_flat_o[32]                     dw after a fill / flattop step from the
                                                         present acc (for the pole unit's look-ahead),
                                                         valid from the third cycle after a step or a
                                                         slope change, held until the next step

  kudu_pole
    in  load_i                                           the active-set load: form r from w_half_t_i
    in  exact_i, w_half_t_i[32]                          active pole form and ω½T, read in the cycle
                                                         after load_i
    in  sample_i, active_i, first_i, slope_i,            the decision cycle and the role taken there
        next_slope_i
    in  dw_i[32], dw_fill_i[32], dw_flat_i[32]           from kudu_detuning
    out coef_a_o[32], coef_b_o[32]                       (A, B) of 6.4/6.7, from the cycle after
                                                         sample_i, stable through the update

  kudu_emulator #(DATA_W, STATE_W)
    in  upd_i, first_i, if_phase_i[2]                    first_i and if_phase_i taken with upd_i
    in  drive_re_i[N], drive_im_i[N], beam_re_i[N], beam_im_i[N]   taken with upd_i
    in  coef_a_i[32], coef_b_i[32], f_re_i[32], f_im_i[32]         stable during an update
    out busy_o, if_o[N], v_valid_o, v_re_o[N], v_im_o[N]
    out state_sat_o, out_sat_o                           with v_valid_o (6.4)

  kudu_monitor #(DATA_W)
    in  busy_i                                           sequencer busy: its rise clears the statistics
    in  dac_update_i, upd_role_i (sample_role_t)         the controller's update and its role
    in  u_re_i[N], u_im_i[N], y_re_i[N], y_im_i[N]       DAC value and field of the update
    in  emu_valid_i, emu_state_sat_i, emu_out_sat_i      the emulator's v_valid_o and flags
    out mon_valid_o, mon_u_re_o[N], mon_u_im_o[N], mon_v_re_o[N], mon_v_im_o[N],
        mon_index_o[16], mon_phase_o[2], mon_first_o, mon_last_o       (6.9)
    out peak_drive_sq_o[32], peak_field_sq_o[32], emu_sat_count_o[16],
        emu_state_sat_o, emu_out_sat_o                   (6.8)
    out idle_o                                           nothing of a pulse sample pending

Read and write ports
--------------------

A read client asks with ``<p>_req_valid``, ``<p>_req_addr[A]``,
``<p>_req_len[8]`` (AXI length: beats − 1) and, for the prefetch,
``<p>_req_tag[2]``; the master answers ``<p>_req_ready``. Beats come back
on ``<p>_beat_valid``, ``<p>_beat_data[64]``, ``<p>_beat_last``,
``<p>_beat_err`` (RRESP[1]) and ``<p>_beat_tag[2]``; a client always takes a
beat. The write client gives ``wr_req_valid``, ``wr_req_addr[A]``,
``wr_req_len[8]`` / ``wr_req_ready``; ``wr_data_valid``, ``wr_data[64]``,
``wr_data_last`` / ``wr_data_ready``; and takes ``wr_resp_valid``,
``wr_resp_err`` (BRESP[1]). The client keeps 4 KB and burst-length rules;
the master checks them with assertions.

Control
-------

::

  kudu_axi_master #(AXI_AW, AXI_DW, AXI_IW, BURST_LEN, axi_req_t, axi_rsp_t)
    in  rd_cache_i[4], rd_prot_i[3], wr_cache_i[4], wr_prot_i[3]
    desc read port  (prefix desc_, no tag)
    pf read port    (prefix pf_, with tag)
    write port      (prefix wr_)
    out rd_idle_o, wr_idle_o                             nothing outstanding
    out axi_req_o (axi_req_t), in axi_rsp_i (axi_rsp_t)

  kudu_desc_fetch #(AXI_AW, MAX_SAMPLES)
    in  start_i, addr_i[32], abort_i                     abort: no re-fetch, drop the result
    read port (prefix rd_, no tag)
    out done_o, result_o (fetch_result_t)
    in  load_active_i                                    copy shadow to active
    out shadow_o (desc_t), active_o (desc_t)            shadow_o is desc_decode of the beat buffer:
                                                         it moves only while beats of a live fetch
                                                         land, and holds from done_o to the next
                                                         start_i

  kudu_prefetch #(AXI_AW, DATA_W, BURST_LEN)
    in  start_i, sp_base_i[32], gain_base_i[32], ff_base_i[32], n_entries_i[16],
        fb_en_i, ff_en_i                                 taken at start_i
    in  abort_i                                          level: issue no new burst
    read port (prefix rd_, with tag: 0 SP, 1 GAIN, 2 FF)
    in  pop_i                                            at the tick: take the staging register
    out entry_valid_o, primed_o                          staging register full; 17 entries (or all)
    out rd_err_o                                         strobe: a table beat with RRESP error, the
                                                         cycle after the beat reaches the client (the
                                                         master registers R: h + 2 in all, 8.1)
    out sp_re_o[N], sp_im_o[N], gain_re_o[N], gain_im_o[N], ff_re_o[N], ff_im_o[N]

  kudu_capture #(AXI_AW, DATA_W, BURST_LEN)
    in  start_i, ucap_base_i[32], vcap_base_i[32], n_samples_i[16], cap_en_i   taken at start_i
    in  abort_i                                          level: no new burst, discard the rest
    in  push_i, u_re_i[N], u_im_i[N], v_re_i[N], v_im_i[N]
    out overflow_o                                       strobe: push while full, the cycle after it
    write port (prefix wr_)
    in  stat_req_i, stat_addr_i[32], stat_rec_i (status_rec_t)
    out stat_done_o, stat_err_o                          strobe, error with it
    out wr_err_o                                         strobe: BRESP error on capture data, the cycle
                                                         after the response reaches the client
    out idle_o                                           nothing pending or outstanding

  kudu_sequencer #(AXI_AW, MAX_SAMPLES)
    in  cfg_i (cfg_t), trig_i, interlock_i               trig_i, interlock_i already synchronized
    in  tick_i, pre_tick_i
    in  upd_load_i                                       controller's pre_update_o
    in  dac_update_i, sat_i                              sat_i: count this sample
    out cfg_o (cfg_t)                                    configuration sampled at the trigger
    out fetch_start_o, fetch_abort_o; in fetch_done_i, fetch_result_i (fetch_result_t)
    in  shadow_i (desc_t)                                accepted descriptor
    out load_active_o
    out pf_start_o, pf_abort_o; in pf_primed_i, pf_entry_valid_i
    out pop_o                                            in the tick cycle of a fill or flattop sample
    out cap_start_o, cap_abort_o; in cap_overflow_i, cap_wr_err_i, cap_idle_i
    in  rd_err_i (table read error), rd_idle_i, wr_idle_i
    out stat_req_o, stat_addr_o[32], stat_rec_o (status_rec_t); in stat_done_i, stat_err_i
    in  peak_drive_sq_i[32], peak_field_sq_i[32], emu_sat_count_i[16],
        emu_state_sat_i, emu_out_sat_i, mon_idle_i       from kudu_monitor (6.8)
    out adc_delay_o[4]                                   sampled cfg adc_delay (15 shown as 14), moved
                                                         to the output
                                                         at the active-set load; 0 after reset
    out role_o (sample_role_t), force_zero_o
    out phase_o (phase_e), busy_o, irq_o, status_o (status_t); in irq_ack_i

11. Verification
================

- The bit-true C++ model (``tb/model``) is written from this specification
  alone, never from the RTL, and decides every expected value.
- Unit tests (``tb/unit``) run each unit under Verilator with assertions on,
  from random initial state, on fixed seeds, against the model.
- The double-precision check (``tb/dp``) runs Eq. (3) in NumPy and
  scipy.signal.lfilter and compares with the model's and the RTL emulator's
  output: within 4 LSB of 18 bits.
- The top-level harness (``tb/top``) runs the whole block against a C++ AXI4
  memory model with seeded random latency and backpressure and a host model
  that rewrites descriptors at random times, and checks every pulse sample for
  sample.

=============================  ================================================================
run                            what it shows
=============================  ================================================================
``model_selfcheck``            the model against hand-computed corners, decay, saturation,
                               descriptor coding and validation, pulse phasing
``model_dp``                   the model's emulator against double precision (30 pulses,
                               both pole forms)
``unit_round_sat``,            exact integer results over parameter sets and corners
``unit_mul``, ``unit_cmul``
``unit_sync``,                 synchronizer delay; FIFO against a queue; tick period, pre-tick
``unit_fifo``, ``unit_timer``  and IF phase
``unit_detector``              the four IF phases against the model
``unit_ctrl``                  the controller against the model: saturation corners, GAIN ±250,
                               enables, role taken at the DAC load, force-zero; latency
``unit_detuning``              the broken line against the model, saturation, held phases
``unit_emulator``              bit for bit against the model, 32 pulses; update time; decay
                               envelope \|E\|^k; outputs in reset and held between updates
``unit_emulator_w24``          the same at STATE_W = 24
``unit_emulator_dp``           the RTL emulator's output against double precision, both forms
``unit_emulator_decay_exp``    exact form: a MAX_SAMPLES TESLA decay within 1 LSB of
                               \|v_0\|·exp(−ω½kT) and phase steps within 6.7's bound, at
                               detuning 0, ±300 Hz and both ends of the range
``unit_emulator_decay_first``  first-order form: the decay follows \|E\|^k; its gap to
                               exp(−ω½kT) is the property of 6.4
``unit_pole``                  the pole unit against the model: corners, random (a, d),
                               look-ahead and hold, both forms, reset in operation
``unit_monitor``               monitor stream and pulse statistics against the model
``unit_seq``                   phases, start delay, roles, every error-table row, irq, counts
``unit_desc_fetch``            decoding, tag tears, re-fetch limit, validation corners, sets
``unit_axi_master``            attributes, outstanding limits, steering, stability rules
``unit_prefetch``              burst rules, credit, disabled streams, priming, stall ridden out
``unit_prefetch_stall16``      the 16 µs read stall at the worst of at least 16 phases
``unit_capture``               addresses, data-before-request, overflow, abort, status write
``top_closed_loop``            feedback and FF on the emulator, several pulses
``top_back_to_back``           pulses back to back with different descriptors, ADC source,
                               external drive
``top_lengths``                1 sample to 4,096 in total, zero-length phases; the full-length
                               pulse at SAMPLE_DIV = 500
``top_rewrites``               260 pulses, descriptor rewritten at random times
``top_stall``                  read stalls; underrun on the last flattop sample
``top_errors``                 every row of the error table, interlock timing
``top_saturation``             GAIN ±250 closed loop
``top_reset``                  reset in the middle of a pulse, from random initial state
``top_exact_pole``             exact-form pulses through fill, flattop and decay, closed
                               loop and with external drive
``top_adc_delay``              ADC capture delay 0, 7 and 14 with a pipelined ADC model
                               fed by a cavity model in the loop; strobe to DAC
``top_emu_sat``                the emulator driven into saturation: flags and counts
``top_last_push``              capture overflow at the last push, at both SAMPLE_DIVs
``top_late_trigger``           triggers in status and in the done cycle (placed at the status
                               write's B + 3), counted in ``status_o``
``top_interlock_idle``         interlock after a pulse's end and in idle
``top_capture_edge``           write stalls at the edge of capture overflow on both sides: an
                               entry is freed when the master takes the v burst's last W beat
``top_interlock_trigger``      interlock held across a trigger, released in the fetch,
                               mid-pulse and between pulses; both sides of the synchronizer edge
=============================  ================================================================

Every top-level run checks the monitor port and the whole 32-byte status
record against the model, and the abort index of every abort kind exactly,
from the bus event's cycle (8.1). It also checks, in every reset cycle, each
output value that section 3 fixes in reset, and that the emulator's outputs
hold between updates and read zero from a release to the first update. The
reset bench (``reset_trigger_div128``, ``reset_trigger_div500``,
``reset_trigger_edge_div128``, ``reset_trigger_edge_div500``,
``reset_short``) checks the same reset values, also right after the release of
a reset shorter than a cycle; in every cycle from a release, zero emulator
outputs up to the first fill or flattop sample's update, zero ``status_o`` up
to the first done and zero monitor payload up to the first ``mon_valid_o``;
and every tick after a reset against the model. Its edge cases put a reset's
assertion or release on each cycle around a rising edge of ``trig_i``, in
idle and in done.

Sign-off targets: ``make formal`` proves the control units' key properties
(``flow/formal``); ``make coverage`` measures RTL line and branch coverage
and the test plan's cover points (``tb/coverage/test_plan.rst``);
``make mutants`` runs the faults of ``tests/mutants/mutants.tsv``: the 30
drawn on ``kudu_llrf``, the 10 drawn on the companion blocks and the reported
faults, each a fault once found to pass every test;
``make pnr`` (release only) takes the block through the OpenROAD flow and
runs the netlist.

Measured figures and the targets they meet are printed by ``make test``:
ADC strobe to DAC update in cycles (target at most 32), the emulator's worst
error against double precision in LSB (at most 4), pulses with mixed settings
over at least 200 mid-pulse rewrites (none), the longest read and write
stalls ridden out (target 16 µs each).
