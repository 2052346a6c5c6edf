// Predistortion table: index and fraction from |u|^2, two banks of one-port
// RAMs split into even and odd entries so that both neighbours of a sample are
// read in one cycle, the shadow-bank write port, and the neighbour difference.
module kudu_predistort_table
  import kudu_predistort_pkg::*;
#(
    parameter  int unsigned DATA_W = 18,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned IdxW   = $clog2(DEPTH)
) (
    input  logic                       clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                       rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                       rd_valid_i,
    // The bits of |u|^2 below the fraction are dropped by design.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [2*DATA_W-1:0] sq_sum_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                       active_bank_i,
    input  logic                       bypass_i,
    input  logic                       wr_valid_i,
    input  logic        [    IdxW-1:0] wr_addr_i,
    input  logic        [2*DATA_W-1:0] wr_data_i,
    output logic                       valid_o,
    output logic signed [  DATA_W-1:0] base_re_o,
    output logic signed [  DATA_W-1:0] base_im_o,
    output logic signed [    DATA_W:0] delta_re_o,
    output logic signed [    DATA_W:0] delta_im_o,
    output logic        [   FracW-1:0] frac_o,
    output logic                       bypass_o
);

  localparam int unsigned SqW = 2 * DATA_W;
  localparam int unsigned EntryW = 2 * DATA_W;
  localparam int unsigned HalfDepth = DEPTH / 2;
  localparam int unsigned HalfAddrW = IdxW - 1;
  localparam int unsigned OneBit = 2 * DATA_W - 2;  // s = 2^OneBit at |u|^2 = 1
  localparam int unsigned PosShift = OneBit - IdxW;  // grid position x = s >> PosShift
  localparam logic [IdxW-1:0] LastIdx = IdxW'(DEPTH - 1);
  localparam int unsigned NumBanks = 2;
  localparam int unsigned NumHalves = 2;  // even entries, odd entries
  localparam int unsigned EvenHalf = 0;
  localparam int unsigned OddHalf = 1;

  // Index, fraction and RAM addresses in the read cycle.
  logic                        over_range;
  logic                        last_segment;
  logic                        clamp;
  logic        [     IdxW-1:0] idx_raw;
  logic        [     IdxW-1:0] idx;
  logic        [    FracW-1:0] frac_raw;
  logic        [    FracW-1:0] frac;
  logic        [HalfAddrW-1:0] even_addr;
  logic        [HalfAddrW-1:0] odd_addr;

  // Registered write port.
  logic                        wr_valid_q;
  logic        [     IdxW-1:0] wr_addr_q;
  logic        [   EntryW-1:0] wr_data_q;

  // RAM read data, one word per bank and half.
  logic        [   EntryW-1:0] rdata        [NumBanks][NumHalves];

  // The sample in the RAM data cycle.
  logic                        rd_valid_q;
  logic                        rd_bank_q;
  logic                        rd_odd_q;
  logic        [    FracW-1:0] rd_frac_q;
  logic                        rd_bypass_q;

  // Neighbour selection and difference.
  logic        [   EntryW-1:0] even_word;
  logic        [   EntryW-1:0] odd_word;
  logic        [   EntryW-1:0] word_lo;
  logic        [   EntryW-1:0] word_hi;
  logic signed [   DATA_W-1:0] lo_re;
  logic signed [   DATA_W-1:0] lo_im;
  logic signed [   DATA_W-1:0] hi_re;
  logic signed [   DATA_W-1:0] hi_im;
  logic signed [     DATA_W:0] delta_re_d;
  logic signed [     DATA_W:0] delta_im_d;

  // Registered outputs.
  logic                        out_valid_q;
  logic signed [   DATA_W-1:0] base_re_q;
  logic signed [   DATA_W-1:0] base_im_q;
  logic signed [     DATA_W:0] delta_re_q;
  logic signed [     DATA_W:0] delta_im_q;
  logic        [    FracW-1:0] frac_q;
  logic                        bypass_q;

  // At or beyond full scale, and in the last segment (no entry above it), the
  // last entry is used as it is.
  assign over_range = |sq_sum_i[SqW-1:OneBit];
  assign idx_raw = sq_sum_i[OneBit-1:PosShift];
  assign frac_raw = sq_sum_i[PosShift-1:PosShift-FracW];
  assign last_segment = (idx_raw == LastIdx);
  assign clamp = over_range || last_segment;
  assign idx = clamp ? LastIdx : idx_raw;
  assign frac = clamp ? '0 : frac_raw;

  // Entry j sits in half j mod 2 at word j/2, so j and j+1 always meet in
  // different halves: the odd half at j/2, the even half at (j+1)/2. For the
  // last entry the even address wraps; that word is unused since f = 0.
  assign odd_addr = idx[IdxW-1:1];
  assign even_addr = idx[IdxW-1:1] + HalfAddrW'(idx[0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else begin
      wr_valid_q <= wr_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_valid_i) begin
      wr_addr_q <= wr_addr_i;
      wr_data_q <= wr_data_i;
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    for (genvar half = 0; half < NumHalves; half++) begin : g_half
      localparam logic BankId = 1'(bank);
      localparam logic HalfId = 1'(half);
      logic wr_hit;
      logic rd_hit;
      logic [HalfAddrW-1:0] addr;

      // Writes go to the shadow bank and reads to the active one, both of the
      // same cycle, so a RAM never sees both at once.
      assign wr_hit = wr_valid_q && (active_bank_i != BankId) && (wr_addr_q[0] == HalfId);
      assign rd_hit = rd_valid_i && (active_bank_i == BankId);
      if (half == OddHalf) begin : g_odd
        assign addr = wr_hit ? wr_addr_q[IdxW-1:1] : odd_addr;
      end else begin : g_even
        assign addr = wr_hit ? wr_addr_q[IdxW-1:1] : even_addr;
      end

      kudu_ram_1p #(
          .WIDTH(EntryW),
          .DEPTH(HalfDepth)
      ) u_ram (
          .clk_i  (clk_i),
          .ce_i   (wr_hit || rd_hit),
          .we_i   (wr_hit),
          .addr_i (addr),
          .wdata_i(wr_data_q),
          .rdata_o(rdata[bank][half])
      );

`ifndef SYNTHESIS
      a_no_read_write_clash :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(wr_hit && rd_hit));
`endif
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q  <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      rd_valid_q  <= rd_valid_i;
      out_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_i) begin
      rd_bank_q   <= active_bank_i;
      rd_odd_q    <= idx[0];
      rd_frac_q   <= frac;
      rd_bypass_q <= bypass_i;
    end
  end

  assign even_word = rdata[rd_bank_q][EvenHalf];
  assign odd_word = rdata[rd_bank_q][OddHalf];
  assign word_lo = rd_odd_q ? odd_word : even_word;  // P_j
  assign word_hi = rd_odd_q ? even_word : odd_word;  // P_(j+1)
  assign lo_re = $signed(word_lo[DATA_W-1:0]);
  assign lo_im = $signed(word_lo[EntryW-1:DATA_W]);
  assign hi_re = $signed(word_hi[DATA_W-1:0]);
  assign hi_im = $signed(word_hi[EntryW-1:DATA_W]);
  assign delta_re_d = {hi_re[DATA_W-1], hi_re} - {lo_re[DATA_W-1], lo_re};
  assign delta_im_d = {hi_im[DATA_W-1], hi_im} - {lo_im[DATA_W-1], lo_im};

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      base_re_q  <= lo_re;
      base_im_q  <= lo_im;
      delta_re_q <= delta_re_d;
      delta_im_q <= delta_im_d;
      frac_q     <= rd_frac_q;
      bypass_q   <= rd_bypass_q;
    end
  end

  assign valid_o = out_valid_q;
  assign base_re_o = base_re_q;
  assign base_im_o = base_im_q;
  assign delta_re_o = delta_re_q;
  assign delta_im_o = delta_im_q;
  assign frac_o = frac_q;
  assign bypass_o = bypass_q;

  if (DEPTH < 16 || (1 << IdxW) != DEPTH) begin : g_bad_depth
    $fatal(1, "kudu_predistort_table: DEPTH must be a power of two, at least 16");
  end
  if (PosShift < FracW) begin : g_bad_frac
    $fatal(1, "kudu_predistort_table: DEPTH too large for the fraction at this DATA_W");
  end

`ifndef SYNTHESIS
  // Edges since the reset released, up to the read delay: no check below
  // compares with, or waits across, a cycle before a reset, however short.
  localparam int unsigned ReadDelay = 2;
  localparam int unsigned AgeW = $clog2(ReadDelay + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(ReadDelay);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i |-> !$isunknown(
      {sq_sum_i, active_bank_i, bypass_i}
  ));
  a_write_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i |-> !$isunknown(
      {wr_addr_i, wr_data_i}
  ));
  a_fixed_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_i |-> ##ReadDelay (valid_o || (reset_age_q != AgeFull)));
  // The reset clears the valid pipeline, so no entry is due in the first edges.
  a_no_spurious_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> (reset_age_q == AgeFull) && $past(
      rd_valid_i, ReadDelay
  ));
  a_clamp_no_fraction :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clamp |-> frac == '0 && idx == LastIdx);
`endif

endmodule
