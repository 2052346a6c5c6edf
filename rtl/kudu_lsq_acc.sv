// kudu_lsq accumulator file and result record: exact sums in 84-bit registers,
// added in four skewed 21-bit segments with a registered carry each, and the
// snapshot into the record at a pulse's close.
module kudu_lsq_acc
  import kudu_lsq_pkg::*;
#(
    parameter int unsigned POLY_ORDER = 2
) (
    input  logic                     clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                     clear_i,
    input  logic                     add_valid_i,
    input  logic        [AccIdW-1:0] add_dest_i,
    input  logic        [  AccW-1:0] add_value_i,
    input  logic                     add_cin_i,
    input  logic                     fire_i,
    input  lsq_meta_t                fire_meta_i,
    output logic                     done_o,
    output lsq_record_t              record_o
);

  // Accumulators the microprogram of this order writes; the others are zero.
  function automatic bit acc_used(int unsigned acc_id, int unsigned order);
    if (acc_id >= AccU) return 1'b1;
    if (acc_id >= AccPP && acc_id < AccQ) begin
      for (int unsigned i = 1; i <= order; i++) begin
        for (int unsigned j = i; j <= order; j++) begin
          if (acc_id == AccPP + pair_index(i, j)) return 1'b1;
        end
      end
      return 1'b0;
    end
    if (acc_id < AccPP) return (acc_id - AccP) <= order;
    if (acc_id < AccR) return (acc_id - AccQ) <= order;
    if (acc_id < AccX) return (acc_id - AccR) <= order;
    return (acc_id - AccX) <= order;
  endfunction

  // Segment stages: stage 0 takes the addend as it comes; stage s adds segment s.
  logic stage_valid[NumSeg];
  logic [AccIdW-1:0] stage_dest[NumSeg];
  logic [AccW-1:0] stage_value[NumSeg];
  logic stage_cin[NumSeg];
  logic [SegW:0] seg_sum[NumSeg];
  logic [AccW-1:0] acc_value[NumAcc];

  assign stage_valid[0] = add_valid_i;
  assign stage_dest[0]  = add_dest_i;
  assign stage_value[0] = add_value_i;
  assign stage_cin[0]   = add_cin_i;

  for (genvar s = 0; s < NumSeg; s++) begin : g_seg
    logic [SegW-1:0] acc_seg;
    assign acc_seg = acc_value[stage_dest[s]][s*SegW+:SegW];
    assign seg_sum[s] = {1'b0, acc_seg} + {1'b0, stage_value[s][s*SegW+:SegW]} +
        (SegW + 1)'(stage_cin[s]);
    if (s + 1 < NumSeg) begin : g_next
      logic valid_q;
      logic carry_q;
      logic [AccIdW-1:0] dest_q;
      logic [AccW-1:0] value_q;
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q <= 1'b0;
          carry_q <= 1'b0;
        end else begin
          valid_q <= stage_valid[s];
          carry_q <= seg_sum[s][SegW];
        end
      end
      // The segments already added are dead in the later stages.
      always_ff @(posedge clk_i) begin
        dest_q  <= stage_dest[s];
        value_q <= stage_value[s];
      end
      assign stage_valid[s+1] = valid_q;
      assign stage_cin[s+1]   = carry_q;
      assign stage_dest[s+1]  = dest_q;
      assign stage_value[s+1] = value_q;
    end
  end

  // The top segment's carry out is beyond every sum's width.
  logic unused_top_carry;
  assign unused_top_carry = seg_sum[NumSeg-1][SegW];

  // Accumulators: data registers, cleared at the first row of each pulse.
  for (genvar a = 0; a < NumAcc; a++) begin : g_acc
    if (acc_used(a, POLY_ORDER)) begin : g_used
      logic [AccW-1:0] acc_q;
      always_ff @(posedge clk_i) begin
        if (clear_i) begin
          acc_q <= '0;
        end else begin
          for (int unsigned s = 0; s < NumSeg; s++) begin
            if (stage_valid[s] && (stage_dest[s] == AccIdW'(a))) begin
              acc_q[s*SegW+:SegW] <= seg_sum[s][SegW-1:0];
            end
          end
        end
      end
      assign acc_value[a] = acc_q;
    end else begin : g_unused
      assign acc_value[a] = '0;
    end
  end

  // Snapshot at the close's answer; a pulse without a row gives zero sums.
  lsq_record_t record_q;
  lsq_record_t record_next;
  logic done_q;
  logic no_rows;

  assign no_rows = (fire_meta_i.rows == '0);

  always_comb begin
    record_next = '0;
    record_next.meta = fire_meta_i;
    if (!no_rows) begin
      for (int unsigned j = 0; j <= MaxOrder; j++) begin
        record_next.zz_p[j] = acc_value[AccP+j][SumW1-1:0];
        record_next.zz_q[j] = acc_value[AccQ+j][SumW1-1:0];
        record_next.zz_r[j] = acc_value[AccR+j][SumW1-1:0];
        record_next.zv_x[j] = acc_value[AccX+j][SumW1-1:0];
      end
      for (int unsigned m = 0; m < NumPairs; m++) begin
        record_next.zz_pp[m] = acc_value[AccPP+m][SumW2-1:0];
      end
      record_next.zz_u = acc_value[AccU][SumW0-1:0];
      record_next.zv_s = acc_value[AccS][SumW0-1:0];
      record_next.zv_g = acc_value[AccG][SumW0-1:0];
      record_next.zv_h = acc_value[AccH][SumW0-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= fire_i;
      if (fire_i) begin
        record_q <= record_next;
      end
    end
  end

  assign done_o   = done_q;
  assign record_o = record_q;

`ifndef SYNTHESIS
  // Checks that look one cycle back start one cycle after reset, so a value
  // from before reset is never compared.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  // The clear of a new pulse never meets a product still being added.
  a_clear_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_i |-> !(stage_valid[0] || stage_valid[1] || stage_valid[2] ||
                                 stage_valid[3]));
  // A snapshot is never taken while a product is still being added.
  a_fire_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fire_i |-> !(stage_valid[0] || stage_valid[1] || stage_valid[2] ||
                                stage_valid[3]));
  // Only accumulators of this order are ever written.
  a_dest_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   add_valid_i |-> (add_dest_i < AccIdW'(NumAcc)));
  // The record changes only with the done strobe.
  a_record_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (past_valid_q && record_q != $past(
      record_q
  )) |-> done_q);
`endif

endmodule
