// kudu-llrf shared definitions: configuration struct, descriptor and status
// record layouts, phase and sample-role types, default AXI4 struct types.
package kudu_pkg;

  // ---------------------------------------------------------------------------
  // Fixed number formats (see the specification, "Number formats")
  // ---------------------------------------------------------------------------
  localparam int unsigned LaneW = 32;  // one component of a 64-bit word
  localparam int unsigned EFmtW = 32;  // omega_half*T, F, detuning start
  localparam int unsigned EFmtFrac = 34;  // their LSB is 2^-34
  localparam int unsigned SlopeW = 32;  // detuning slopes
  localparam int unsigned SlopeFrac = 46;  // slope LSB is 2^-46 per sample
  localparam int unsigned DetAccW = 48;  // detuning accumulator
  localparam int unsigned DetAccFrac = 50;  // accumulator LSB is 2^-50
  localparam int unsigned CalFracLoss = 3;  // C, D: Q3.(DATA_W-3)
  localparam int unsigned GainFracLoss = 9;  // GAIN: Q9.(DATA_W-9)
  localparam int unsigned StateIntBits = 2;  // emulator state: Q2.(STATE_W-2)

  // ---------------------------------------------------------------------------
  // Exact pole form: shift-add (CORDIC) evaluation of exp(-w_half_t) and of
  // exp(-w_half_t) * (cos dw, sin dw), in Q2.38 (see the specification, "Exact pole")
  // ---------------------------------------------------------------------------
  localparam int unsigned PoleW = 40;
  localparam int unsigned PoleFrac = 38;
  localparam int unsigned PoleHypSteps = 36;
  localparam int unsigned PoleCircSteps = 34;
  localparam int unsigned PoleCircFirstShift = 3;  // circular step s shifts by 3 + s
  // Icarus 13, which reads this package only for its types in the gate-level
  // reset check, cannot read unpacked array parameters: it defines
  // KUDU_TYPES_ONLY and skips the step tables, which only kudu_pole uses.
`ifndef KUDU_TYPES_ONLY
  // Hyperbolic steps: shift i of each step (4 and 13 repeat)
  localparam logic [6-1:0] PoleHypShift[36] = '{
      6'd3,
      6'd4,
      6'd4,
      6'd5,
      6'd6,
      6'd7,
      6'd8,
      6'd9,
      6'd10,
      6'd11,
      6'd12,
      6'd13,
      6'd13,
      6'd14,
      6'd15,
      6'd16,
      6'd17,
      6'd18,
      6'd19,
      6'd20,
      6'd21,
      6'd22,
      6'd23,
      6'd24,
      6'd25,
      6'd26,
      6'd27,
      6'd28,
      6'd29,
      6'd30,
      6'd31,
      6'd32,
      6'd33,
      6'd34,
      6'd35,
      6'd36
  };
  // round(atanh(2^-i) * 2^38) for each hyperbolic step
  localparam logic [PoleW-1:0] PoleAtanh[36] = '{
      40'h080ac48e4f,
      40'h04015622b5,
      40'h04015622b5,
      40'h02002ab112,
      40'h0100055589,
      40'h008000aaac,
      40'h0040001555,
      40'h00200002ab,
      40'h0010000055,
      40'h000800000b,
      40'h0004000001,
      40'h0002000000,
      40'h0002000000,
      40'h0001000000,
      40'h0000800000,
      40'h0000400000,
      40'h0000200000,
      40'h0000100000,
      40'h0000080000,
      40'h0000040000,
      40'h0000020000,
      40'h0000010000,
      40'h0000008000,
      40'h0000004000,
      40'h0000002000,
      40'h0000001000,
      40'h0000000800,
      40'h0000000400,
      40'h0000000200,
      40'h0000000100,
      40'h0000000080,
      40'h0000000040,
      40'h0000000020,
      40'h0000000010,
      40'h0000000008,
      40'h0000000004
  };
  // round(atan(2^-i) * 2^38), i = 3 + step
  localparam logic [PoleW-1:0] PoleAtan[34] = '{
      40'h07f56ea6ab,
      40'h03feab76e6,
      40'h01ffd55bbb,
      40'h00fffaaade,
      40'h007fff5557,
      40'h003fffeaab,
      40'h001ffffd55,
      40'h000fffffab,
      40'h0007fffff5,
      40'h0003ffffff,
      40'h0002000000,
      40'h0001000000,
      40'h0000800000,
      40'h0000400000,
      40'h0000200000,
      40'h0000100000,
      40'h0000080000,
      40'h0000040000,
      40'h0000020000,
      40'h0000010000,
      40'h0000008000,
      40'h0000004000,
      40'h0000002000,
      40'h0000001000,
      40'h0000000800,
      40'h0000000400,
      40'h0000000200,
      40'h0000000100,
      40'h0000000080,
      40'h0000000040,
      40'h0000000020,
      40'h0000000010,
      40'h0000000008,
      40'h0000000004
  };
`endif
  // round(2^38 / (Kh * Kc)): Kh, Kc the products of sqrt(1 - 2^-2i), sqrt(1 + 2^-2i) over the steps
  localparam logic [PoleW-1:0] PoleX0 = 40'h40223b694f;

  // ---------------------------------------------------------------------------
  // Memory layouts
  // ---------------------------------------------------------------------------
  localparam int unsigned WordBytes = 8;  // AXI_DW = 64
  localparam int unsigned DescWords = 16;
  localparam int unsigned DescBytes = DescWords * WordBytes;  // 128, also its alignment
  localparam int unsigned StatusWords = 4;
  localparam int unsigned StatusBytes = StatusWords * WordBytes;  // 32, also its alignment
  localparam int unsigned SampleIdxW = 16;
  localparam int unsigned FifoDepth = 16;  // prefetch FIFO entries
  // Capture store: one entry more than the prefetch FIFO. A write stall that
  // starts just after a push holds that sample before its AW can go out, so the
  // 16 pushes of a 16 us stall need room for 17 (the read side's 17th place is
  // its staging register).
  localparam int unsigned CapDepth = FifoDepth + 1;
  localparam int unsigned MaxOutstanding = 4;  // AXI bursts in flight per direction
  localparam int unsigned PageBytes = 4096;  // no burst crosses this boundary
  localparam int unsigned LenW = 16;
  localparam int unsigned PageBeatsW = $clog2(PageBytes / WordBytes) + 1;  // 1 to 512 beats

  // Beats from a word address to the end of its 4 KB page (1 to 512): no burst
  // may run past it. Callers pass whole byte addresses; only the word-in-page
  // bits matter here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PageBeatsW-1:0] page_beats_left(input logic [31:0] addr);
    /* verilator lint_on UNUSEDSIGNAL */
    localparam int unsigned PageOffW = $clog2(PageBytes);
    localparam int unsigned WordOffW = $clog2(WordBytes);
    logic [PageOffW-WordOffW-1:0] word_in_page;
    word_in_page = addr[PageOffW-1:WordOffW];
    return PageBeatsW'(PageBytes / WordBytes) - PageBeatsW'(word_in_page);
  endfunction

  // ADC capture delay: cycles from adc_strobe_o to the cycle adc_data_i is taken.
  localparam int unsigned AdcDelayW = 4;
  localparam int unsigned AdcDelayMax = 14;  // larger values act as this

  // Descriptor word indices
  localparam int unsigned DwTagFlags = 0;
  localparam int unsigned DwLengths = 1;
  localparam int unsigned DwSpGain = 2;
  localparam int unsigned DwFfUcap = 3;
  localparam int unsigned DwVcapStatus = 4;
  localparam int unsigned DwC = 5;
  localparam int unsigned DwD = 6;
  localparam int unsigned DwU0 = 7;
  localparam int unsigned DwF = 8;
  localparam int unsigned DwWhalfDetune = 9;
  localparam int unsigned DwSlopes = 10;
  localparam int unsigned DwUb = 11;
  localparam int unsigned DwUbWindow = 12;
  localparam int unsigned DwTagLast = 15;

  // Flag bits in descriptor word 0 (bit positions within the word)
  localparam int unsigned DfFbEn = 32;  // feedback: SP and GAIN tables used
  localparam int unsigned DfFfEn = 33;  // feed-forward: FF table used
  localparam int unsigned DfCapEn = 34;  // capture u_k and v_k
  localparam int unsigned DfDetEmu = 35;  // detector input: 0 ADC pins, 1 emulator
  localparam int unsigned DfEmuExt = 36;  // emulator drive: 0 controller, 1 ext pins
  localparam int unsigned DfPoleExact = 37;  // emulator pole: 0 first-order, 1 exact

  // A complex value as it sits in one 64-bit word: real part in bits [31:0].
  // Data-width fields use the low DATA_W bits of each lane.
  typedef struct packed {
    logic [LaneW-1:0] im;
    logic [LaneW-1:0] re;
  } lane_cplx_t;

  // The descriptor, decoded. The active register set and its shadow hold this.
  typedef struct packed {
    logic [31:0]           tag;
    logic                  fb_en;
    logic                  ff_en;
    logic                  cap_en;
    logic                  det_emu;
    logic                  emu_ext;
    logic                  pole_exact;
    logic [LenW-1:0]       fill_len;
    logic [LenW-1:0]       flat_len;
    logic [LenW-1:0]       decay_len;
    logic [31:0]           sp_base;
    logic [31:0]           gain_base;
    logic [31:0]           ff_base;
    logic [31:0]           ucap_base;
    logic [31:0]           vcap_base;
    logic [31:0]           status_base;
    lane_cplx_t            c;
    lane_cplx_t            d;
    lane_cplx_t            u0;
    lane_cplx_t            f;
    logic [EFmtW-1:0]      w_half_t;
    logic [EFmtW-1:0]      detune_start;
    logic [SlopeW-1:0]     fill_slope;
    logic [SlopeW-1:0]     flat_slope;
    lane_cplx_t            ub;
    logic [SampleIdxW-1:0] ub_start;
    logic [SampleIdxW-1:0] ub_len;
  } desc_t;

  typedef logic [DescWords*64-1:0] desc_raw_t;  // word i at bits [64*i +: 64]

  function automatic logic [63:0] desc_word(input desc_raw_t raw, input int unsigned index);
    return raw[64*index+:64];
  endfunction

  function automatic desc_t desc_decode(input desc_raw_t raw);
    desc_t desc;
    // Reserved bits of words 1 and 12 are read and ignored.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [63:0] word0;
    logic [63:0] word1;
    logic [63:0] word2;
    logic [63:0] word3;
    logic [63:0] word4;
    logic [63:0] word9;
    logic [63:0] word10;
    logic [63:0] word12;
    /* verilator lint_on UNUSEDSIGNAL */
    word0 = desc_word(raw, DwTagFlags);
    word1 = desc_word(raw, DwLengths);
    word2 = desc_word(raw, DwSpGain);
    word3 = desc_word(raw, DwFfUcap);
    word4 = desc_word(raw, DwVcapStatus);
    word9 = desc_word(raw, DwWhalfDetune);
    word10 = desc_word(raw, DwSlopes);
    word12 = desc_word(raw, DwUbWindow);
    desc.tag = word0[31:0];
    desc.fb_en = word0[DfFbEn];
    desc.ff_en = word0[DfFfEn];
    desc.cap_en = word0[DfCapEn];
    desc.det_emu = word0[DfDetEmu];
    desc.emu_ext = word0[DfEmuExt];
    desc.pole_exact = word0[DfPoleExact];
    desc.fill_len = word1[15:0];
    desc.flat_len = word1[31:16];
    desc.decay_len = word1[47:32];
    desc.sp_base = word2[31:0];
    desc.gain_base = word2[63:32];
    desc.ff_base = word3[31:0];
    desc.ucap_base = word3[63:32];
    desc.vcap_base = word4[31:0];
    desc.status_base = word4[63:32];
    desc.c = desc_word(raw, DwC);
    desc.d = desc_word(raw, DwD);
    desc.u0 = desc_word(raw, DwU0);
    desc.f = desc_word(raw, DwF);
    desc.w_half_t = word9[31:0];
    desc.detune_start = word9[63:32];
    desc.fill_slope = word10[31:0];
    desc.flat_slope = word10[63:32];
    desc.ub = desc_word(raw, DwUb);
    desc.ub_start = word12[15:0];
    desc.ub_len = word12[31:16];
    return desc;
  endfunction

  // Status record, 32 bytes: word w is bits [64*w +: 64].
  typedef struct packed {
    logic [31:0] peak_field_sq;  // word 3 [63:32], |y|^2 peak, unsigned, LSB 2^-31
    logic [31:0] peak_drive_sq;  // word 3 [31:0], |u|^2 peak, unsigned, LSB 2^-31
    logic [31:0] reserved;       // word 2 [63:32], written as zero
    logic [15:0] emu_sat_count;  // word 2 [31:16], saturating
    logic [15:0] ignored_trigs;  // word 2 [15:0], saturating
    logic [15:0] sat_count;      // word 1 [63:48], saturating
    logic [15:0] abort_index;    // word 1 [47:32]
    logic [31:0] flags;          // word 1 [31:0], bits below
    logic [31:0] pulse_count;    // word 0 [63:32]
    logic [31:0] tag;            // word 0 [31:0]
  } status_rec_t;

  localparam int unsigned SfDone = 0;
  localparam int unsigned SfSkipped = 1;
  localparam int unsigned SfAborted = 2;
  localparam int unsigned SfAddrErr = 3;
  localparam int unsigned SfDescBusErr = 4;
  localparam int unsigned SfTorn = 5;
  localparam int unsigned SfLenErr = 6;
  localparam int unsigned SfAlignErr = 7;
  localparam int unsigned SfLateStart = 8;
  localparam int unsigned SfUnderrun = 9;
  localparam int unsigned SfRdErr = 10;
  localparam int unsigned SfWrErr = 11;
  localparam int unsigned SfCapOverflow = 12;
  localparam int unsigned SfInterlock = 13;
  localparam int unsigned SfTrigIgnored = 14;
  localparam int unsigned SfSaturated = 15;
  localparam int unsigned SfEmuStateSat = 16;  // emulator state clipped in a pulse sample
  localparam int unsigned SfEmuOutSat = 17;  // emulator output or IF sample clipped

  // Squared-magnitude peaks: |x|^2 of two DATA_W components, LSB 2^-31 of full scale^2.
  localparam int unsigned PeakSqW = 32;

  // What status_o holds after each pulse.
  typedef struct packed {
    status_rec_t rec;
    logic        written;  // the record was written to memory and answered OKAY
    logic        wr_err;   // the status write was answered with an error
  } status_t;

  // ---------------------------------------------------------------------------
  // Run-time configuration, sampled at each accepted trigger
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic                 enable;       // accept triggers
    logic                 irq_en;       // raise irq_o at the end of each pulse
    logic [31:0]          desc_addr;    // descriptor address, 128-byte aligned
    logic [15:0]          start_delay;  // sample ticks from trigger to first sample (0 acts as 1)
    logic [3:0]           rd_cache;     // ARCACHE
    logic [2:0]           rd_prot;      // ARPROT
    logic [3:0]           wr_cache;     // AWCACHE
    logic [2:0]           wr_prot;      // AWPROT
    logic [AdcDelayW-1:0] adc_delay;    // cycles from adc_strobe_o to taking adc_data_i (0 to 14)
  } cfg_t;

  // ---------------------------------------------------------------------------
  // Pulse phases, sample roles, fetch results
  // ---------------------------------------------------------------------------
  typedef enum logic [3:0] {
    PhIdle      = 4'd0,
    PhFetch     = 4'd1,
    PhWaitStart = 4'd2,
    PhFill      = 4'd3,
    PhFlattop   = 4'd4,
    PhDecay     = 4'd5,
    PhDrain     = 4'd6,
    PhStatus    = 4'd7,
    PhDone      = 4'd8
  } phase_e;

  typedef enum logic [1:0] {
    SlopeNone = 2'd0,
    SlopeFill = 2'd1,
    SlopeFlat = 2'd2
  } slope_sel_e;

  // Role of the current sample; the sequencer updates it at each tick edge.
  typedef struct packed {
    logic                  active;      // fill, flattop or decay of a pulse, not aborted
    logic                  first;       // sample index 0 of a pulse
    logic                  last;        // sample index n_all - 1 of a pulse (with active)
    slope_sel_e            slope;       // detuning slope of this sample
    slope_sel_e            next_slope;  // slope of sample index + 1 if the pulse runs on
    logic                  drive_en;    // fill or flattop, not aborted
    logic                  capture;     // active and capture enabled
    logic                  beam;        // active and inside the beam-loading window
    logic [SampleIdxW-1:0] index;       // sample index within the pulse
  } sample_role_t;

  typedef struct packed {
    logic bus_err;    // RRESP error on a descriptor beat
    logic torn;       // tags unequal after the last re-fetch
    logic len_err;    // lengths sum to zero or above MAX_SAMPLES
    logic align_err;  // a used base address misaligned or its buffer beyond AXI_AW
    logic status_ok;  // the status address is aligned and in range
  } fetch_result_t;

  localparam int unsigned DescRefetches = 3;  // re-fetches after the first read

  // Monitor port phase code (mon_phase_o), valid with mon_valid_o.
  localparam logic [1:0] MonFill = 2'd1;
  localparam logic [1:0] MonFlattop = 2'd2;
  localparam logic [1:0] MonDecay = 2'd3;

  // ---------------------------------------------------------------------------
  // Default AXI4 struct types (AXI_AW = 32, AXI_DW = 64, AXI_IW = 4)
  // ---------------------------------------------------------------------------
  localparam int unsigned AxiAwDefault = 32;
  localparam int unsigned AxiDwDefault = 64;
  localparam int unsigned AxiIwDefault = 4;

  localparam logic [1:0] AxiBurstIncr = 2'b01;

  typedef struct packed {
    logic [AxiIwDefault-1:0] id;
    logic [AxiAwDefault-1:0] addr;
    logic [7:0]              len;
    logic [2:0]              size;
    logic [1:0]              burst;
    logic                    lock;
    logic [3:0]              cache;
    logic [2:0]              prot;
    logic [3:0]              qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDwDefault-1:0]   data;
    logic [AxiDwDefault/8-1:0] strb;
    logic                      last;
  } axi_w_t;

  typedef struct packed {
    logic [AxiIwDefault-1:0] id;
    logic [1:0]              resp;
  } axi_b_t;

  typedef struct packed {
    logic [AxiIwDefault-1:0] id;
    logic [AxiDwDefault-1:0] data;
    logic [1:0]              resp;
    logic                    last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ax_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

endpackage
