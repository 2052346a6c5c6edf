// Rounded division of kudu_detune_est: quo = sat_32(floor((2 num + den) / (2 den)))
// for den > 0, by restoring division on the magnitude, one quotient bit per two
// cycles (each compare a 25-bit subtract, then the upper 25 bits with the borrow).
module kudu_detune_est_div #(
    parameter int unsigned NUM_W = 81,
    parameter int unsigned DEN_W = 48,
    parameter int unsigned QUO_W = 32
) (
    input  logic                    clk_i,
    // rst_ni also disables the assertions, which Verilator counts as a
    // synchronous use; it is an asynchronous reset only.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                    rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                    start_i,
    input  logic signed [NUM_W-1:0] num_i,
    input  logic        [DEN_W-1:0] den_i,
    output logic                    busy_o,
    // done_o one cycle, 70 cycles after start_i; quo_o and sat_o held after it.
    output logic                    done_o,
    output logic signed [QUO_W-1:0] quo_o,
    output logic                    sat_o
);

  // A negative numerator divides its complement: floor(p / d) = -1 - floor(~p / d),
  // and the remainder mirrors, so the round-up test becomes 2 r' + 1 < d.
  // With P = |num| in that sense the quotient overflows QUO_W bits exactly when
  // floor(P / 2^QUO_W) >= d; otherwise the remainder starts there.
  localparam int unsigned MagW = NUM_W - 1;  // P = num or ~num, non-negative
  localparam int unsigned RemW = DEN_W + 2;  // 2 r + 1 < 2 den
  localparam int unsigned LoW = RemW / 2;
  localparam int unsigned HiW = RemW - LoW;
  localparam int unsigned BitW = $clog2(QUO_W);
  localparam int unsigned ResW = QUO_W + 2;  // -1 - q + up and q + up, signed

  typedef enum logic [1:0] {
    StIdle    = 2'd0,
    StCmpLow  = 2'd1,
    StCmpHigh = 2'd2,
    StFinal   = 2'd3
  } state_e;

  // What the compare in flight decides.
  typedef enum logic [1:0] {
    ModeCheck = 2'd0,  // overflow: floor(P / 2^QUO_W) >= den
    ModeStep  = 2'd1,  // quotient bit
    ModeRound = 2'd2   // round up
  } mode_e;

  state_e                  state_q;
  mode_e                   mode_q;
  logic                    done_q;
  logic                    neg_q;
  logic                    ovf_q;
  logic                    up_q;
  logic        [ BitW-1:0] bit_q;
  logic        [ MagW-1:0] mag_q;
  logic        [DEN_W-1:0] den_q;
  logic        [ RemW-1:0] cmp_q;  // the value compared against den
  logic        [  LoW-1:0] low_diff_q;
  logic                    borrow_q;
  logic        [QUO_W-1:0] quot_q;
  logic signed [QUO_W-1:0] quo_q;
  logic                    sat_q;

  // ---------------------------------------------------------------------------
  // Compare: cmp - den in two halves
  // ---------------------------------------------------------------------------
  logic        [    LoW:0] low_sub;
  logic        [    HiW:0] high_sub;
  logic                    cmp_ge;
  logic        [ RemW-1:0] cmp_diff;
  logic        [ RemW-1:0] rem_next;
  logic                    next_bit;
  logic        [QUO_W-1:0] mag_low;

  assign low_sub = {1'b0, cmp_q[LoW-1:0]} - {1'b0, den_q[LoW-1:0]};
  assign high_sub = {1'b0, cmp_q[RemW-1:LoW]} - (HiW + 1)'(den_q[DEN_W-1:LoW]) -
      (HiW + 1)'(borrow_q);
  assign cmp_ge = !high_sub[HiW];
  assign cmp_diff = {high_sub[HiW-1:0], low_diff_q};
  assign rem_next = cmp_ge ? cmp_diff : cmp_q;
  // The dividend bit the next step shifts in (bit_q - 1 after this one).
  assign mag_low = mag_q[QUO_W-1:0];
  assign next_bit = mag_low[bit_q-BitW'(1)];

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic signed [ResW-1:0] res_wide;
  logic                   res_fits;
  localparam logic signed [QUO_W-1:0] QuoMax = {1'b0, {(QUO_W - 1) {1'b1}}};
  localparam logic signed [QUO_W-1:0] QuoMin = {1'b1, {(QUO_W - 1) {1'b0}}};

  assign res_wide = neg_q ? ($signed(
      ~ResW'(quot_q)
  ) + ResW'(up_q)) : ($signed(
      ResW'(quot_q)
  ) + ResW'(up_q));
  assign res_fits = (res_wide >= ResW'(QuoMin)) && (res_wide <= ResW'(QuoMax));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      mode_q  <= ModeCheck;
      done_q  <= 1'b0;
      bit_q   <= '0;
      ovf_q   <= 1'b0;
      up_q    <= 1'b0;
      quo_q   <= '0;
      sat_q   <= 1'b0;
    end else begin
      done_q <= 1'b0;
      case (state_q)
        StIdle: begin
          if (start_i) begin
            state_q <= StCmpLow;
            mode_q  <= ModeCheck;
          end
        end
        StCmpLow: begin
          state_q <= StCmpHigh;
        end
        StCmpHigh: begin
          state_q <= StCmpLow;
          case (mode_q)
            ModeCheck: begin
              ovf_q <= cmp_ge;
              if (cmp_ge) begin
                state_q <= StFinal;
              end else begin
                mode_q <= ModeStep;
                bit_q  <= BitW'(QUO_W - 1);
              end
            end
            ModeStep: begin
              if (bit_q == '0) begin
                mode_q <= ModeRound;
              end else begin
                bit_q <= bit_q - BitW'(1);
              end
            end
            default: begin
              // Round up: 2 r >= den for a non-negative numerator, 2 r' + 1 < den else.
              up_q    <= neg_q ? !cmp_ge : cmp_ge;
              state_q <= StFinal;
            end
          endcase
        end
        default: begin
          state_q <= StIdle;
          done_q  <= 1'b1;
          if (ovf_q || !res_fits) begin
            quo_q <= neg_q ? QuoMin : QuoMax;
            sat_q <= 1'b1;
          end else begin
            quo_q <= QUO_W'(res_wide);
            sat_q <= 1'b0;
          end
        end
      endcase
    end
  end

  // Datapath: unreset, qualified by the state.
  always_ff @(posedge clk_i) begin
    if ((state_q == StIdle) && start_i) begin
      neg_q <= num_i[NUM_W-1];
      mag_q <= num_i[NUM_W-1] ? ~num_i[MagW-1:0] : num_i[MagW-1:0];
      den_q <= den_i;
      cmp_q <= RemW'((num_i[NUM_W-1] ? ~num_i[MagW-1:0] : num_i[MagW-1:0]) >> QUO_W);
    end else if (state_q == StCmpLow) begin
      low_diff_q <= low_sub[LoW-1:0];
      borrow_q   <= low_sub[LoW];
    end else if (state_q == StCmpHigh) begin
      case (mode_q)
        ModeCheck: begin
          // The remainder is cmp itself (below den unless it overflows).
          cmp_q <= {cmp_q[RemW-2:0], mag_q[QUO_W-1]};
        end
        ModeStep: begin
          quot_q[bit_q] <= cmp_ge;
          cmp_q <= (bit_q == '0) ? {rem_next[RemW-2:0], neg_q} : {rem_next[RemW-2:0], next_bit};
        end
        default: begin
        end
      endcase
    end
  end

  assign busy_o = (state_q != StIdle);
  assign done_o = done_q;
  assign quo_o  = quo_q;
  assign sat_o  = sat_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (state_q == StIdle));
  // The partial remainder stays below the divisor, so 2 r + 1 fits RemW bits.
  a_rem_below_den :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ((state_q == StCmpHigh) && (mode_q == ModeStep)) |-> (rem_next < RemW'(den_q)));
  // Edges since the reset released, up to the shortest division. A reset
  // inside a division's window, however short, puts some point of the window
  // within DoneMin edges of its release; that point ends the wait, as the
  // division it cut off is not due to finish.
  localparam int unsigned DoneMin = 4;
  localparam int unsigned DoneMax = 70;
  localparam int unsigned AgeW = $clog2(DoneMin + 1);
  localparam logic [AgeW-1:0] AgeFull = AgeW'(DoneMin);
  logic [AgeW-1:0] reset_age_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reset_age_q <= '0;
    end else if (reset_age_q != AgeFull) begin
      reset_age_q <= reset_age_q + AgeW'(1);
    end
  end
  a_done_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (start_i && (state_q == StIdle)) |-> ##[DoneMin:DoneMax] (done_o || (reset_age_q != AgeFull)));
`endif

  if (NUM_W < QUO_W + 2 || DEN_W + 2 > NUM_W) begin : g_bad_params
    $fatal(1, "kudu_detune_est_div: widths out of range");
  end

endmodule
