// Types and constants of the least-squares accumulator kudu_lsq: configuration,
// result record, close record and the datapath's microprogram format.
package kudu_lsq_pkg;

  localparam int unsigned DataW = 18;  // monitor u and v components, Q1.17
  localparam int unsigned MaxOrder = 3;  // largest detuning polynomial order
  localparam int unsigned NumPairs = 6;  // base pairs (i, j), 1 <= i <= j <= MaxOrder
  localparam int unsigned BaseFrac = 17;  // base functions are 17-bit unsigned integers
  localparam int unsigned MaxShift = 12;  // largest base-function span exponent
  localparam int unsigned MaxRows = 4095;  // rows accumulated per pulse at most
  localparam int unsigned RowsW = 12;
  localparam int unsigned IndexW = 16;
  localparam int unsigned SumW0 = 49;  // sums of 37-bit terms
  localparam int unsigned SumW1 = 65;  // sums of 53-bit terms
  localparam int unsigned SumW2 = 82;  // sums of 70-bit terms
  localparam int unsigned SegW = 21;  // accumulator segment, one add per stage
  localparam int unsigned NumSeg = 4;
  localparam int unsigned AccW = SegW * NumSeg;  // 84
  localparam int unsigned RowBusy = 104;  // datapath cycles per row
  localparam int unsigned TempW = 37;  // P, Q, R, X
  localparam int unsigned WeightW = 34;  // b_i * b_j
  localparam int unsigned ProdW = 2 * DataW;  // one partial product
  localparam int unsigned MaxOps = 94;  // partial products per row at MaxOrder

  // Range selection and the monitor's phase codes.
  localparam logic [1:0] RangeDecay = 2'd0;
  localparam logic [1:0] RangeFill = 2'd1;
  localparam logic [1:0] RangeFlat = 2'd2;
  localparam logic [1:0] RangeWindow = 2'd3;
  localparam logic [1:0] MonFill = 2'd1;
  localparam logic [1:0] MonFlat = 2'd2;
  localparam logic [1:0] MonDecay = 2'd3;

  typedef struct packed {
    logic              enable;
    logic [1:0]        range_sel;
    logic              u_lag;
    logic [3:0]        base_shift;
    logic [IndexW-1:0] win_start;
    logic [IndexW-1:0] win_len;
  } lsq_cfg_t;

  typedef struct packed {
    logic aborted;
    logic row_limit;
    logic seq_err;
    logic overrun;
    logic base_clip;
  } lsq_flags_t;

  // What the record says about a closed pulse besides its sums.
  typedef struct packed {
    lsq_flags_t        flags;
    logic [1:0]        range_sel;
    logic              u_lag;
    logic [3:0]        base_shift;
    logic [RowsW-1:0]  rows;
    logic [IndexW-1:0] first_index;
  } lsq_meta_t;

  typedef struct packed {
    lsq_meta_t                      meta;
    logic [MaxOrder:0][SumW1-1:0]   zz_p;
    logic [NumPairs-1:0][SumW2-1:0] zz_pp;
    logic [MaxOrder:0][SumW1-1:0]   zz_q;
    logic [MaxOrder:0][SumW1-1:0]   zz_r;
    logic [MaxOrder:0][SumW1-1:0]   zv_x;
    logic [SumW0-1:0]               zz_u;
    logic [SumW0-1:0]               zv_s;
    logic [SumW0-1:0]               zv_g;
    logic [SumW0-1:0]               zv_h;
  } lsq_record_t;

  // Accumulator numbers in the accumulator file.
  localparam int unsigned AccP = 0;  // zz_p[j]: AccP + j
  localparam int unsigned AccPP = 4;  // zz_pp[m]: AccPP + m
  localparam int unsigned AccQ = 10;  // zz_q[j]
  localparam int unsigned AccR = 14;  // zz_r[j]
  localparam int unsigned AccX = 18;  // zv_x[j]
  localparam int unsigned AccU = 22;
  localparam int unsigned AccS = 23;
  localparam int unsigned AccG = 24;
  localparam int unsigned AccH = 25;
  localparam int unsigned NumAcc = 26;
  localparam int unsigned AccIdW = 5;

  // Temporaries (two-product sums used again as wide operands).
  localparam int unsigned TmpP = 0;
  localparam int unsigned TmpQ = 1;
  localparam int unsigned TmpR = 2;
  localparam int unsigned TmpX = 3;
  localparam int unsigned NumTmp = 4;

  // Operand sources of the multiplier, the same list for both operands.
  localparam int unsigned SrcVr = 0;
  localparam int unsigned SrcVi = 1;
  localparam int unsigned SrcVpr = 2;
  localparam int unsigned SrcVpi = 3;
  localparam int unsigned SrcUr = 4;
  localparam int unsigned SrcUi = 5;
  localparam int unsigned SrcB1 = 6;
  localparam int unsigned SrcB2 = 7;
  localparam int unsigned SrcB3 = 8;
  localparam int unsigned SrcTmp = 9;  // + 3 * temporary + chunk (chunks 0, 1, 2)
  localparam int unsigned SrcW = 21;  // + 2 * pair + chunk (chunks 0, 1)
  localparam int unsigned NumSrc = 33;
  localparam int unsigned SrcW_ = 6;

  // What happens to one partial product once it leaves the multiplier.
  typedef struct packed {
    logic              valid;
    logic [1:0]        shift;      // product weight 2^(17 * shift)
    logic              negate;     // subtract the product
    logic              acc_en;
    logic [AccIdW-1:0] acc_id;
    logic              tmp_en;
    logic [1:0]        tmp_id;
    logic              tmp_first;  // the temporary starts from this product
    logic              w_en;       // the product is the base weight W[w_id]
    logic [2:0]        w_id;
  } lsq_ctl_t;

  // One microprogram step: one partial product, its operands and its use.
  typedef struct packed {
    logic [SrcW_-1:0] src_a;
    logic [SrcW_-1:0] src_b;
    lsq_ctl_t         ctl;
  } lsq_op_t;

  // Pair index m(i, j) of 1 <= i <= j <= MaxOrder in the record's order.
  function automatic int unsigned pair_index(int unsigned i, int unsigned j);
    int unsigned idx;
    idx = 0;
    for (int unsigned ii = 1; ii <= MaxOrder; ii++) begin
      for (int unsigned jj = ii; jj <= MaxOrder; jj++) begin
        if (ii < i || (ii == i && jj < j)) idx++;
      end
    end
    return idx;
  endfunction

  // Partial products per row for order L (section 6 of the specification).
  function automatic int unsigned num_ops(int unsigned order);
    return 16 + (order * (order + 1)) / 2 + 12 * order + 3 * order * (order + 1);
  endfunction

endpackage
