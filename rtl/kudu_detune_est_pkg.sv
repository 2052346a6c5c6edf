// Types and constants of kudu_detune_est, the detuning and half-bandwidth
// estimator: configuration and result structs, widths, CORDIC tables.
package kudu_detune_est_pkg;

  localparam int unsigned DataW = 18;  // monitor v components, Q1.17
  localparam int unsigned MagW = 2 * DataW;  // |v|^2, LSB 2^-34
  localparam int unsigned ProdW = 2 * DataW + 1;  // components of v_k * conj(v_(k-L))
  localparam int unsigned IndexW = 16;  // monitor sample index
  localparam int unsigned AngW = 32;  // E format, LSB 2^-34
  localparam int unsigned LnW = 31;  // ln |v|^2 of the integer, LSB 2^-26
  localparam int unsigned CordW = 42;  // CORDIC x, y, z
  localparam int unsigned CordFrac = 38;  // z fraction bits
  localparam int unsigned CordSteps = 36;
  localparam int unsigned CordGuard = 4;  // guard bits of the circular x, y
  localparam int unsigned LeadW = 6;  // leading-one position of |v|^2 (0 .. 35)
  localparam int unsigned JW = 12;  // decay offset inside the fit window
  localparam int unsigned CountW = 13;  // samples per pulse, up to 4096
  localparam int unsigned CounterW = 16;  // drop and lost counters
  localparam int unsigned EstLatency = 96;  // mon_valid_i to est_valid_o
  localparam int unsigned MinSpacing = 100;  // cycles between accepted samples
  localparam int unsigned DoneLatency = 600;  // last sample's mon_valid_i to done_o
  localparam int unsigned MaxWindow = 4096;  // the sum widths hold up to this window

  // Exact fit sums over at most 4096 samples, j < 4096, ln < 2^31, |dw| <= 2^31.
  localparam int unsigned SumJW = 23;
  localparam int unsigned SumJJW = 35;
  localparam int unsigned SumLW = 43;
  localparam int unsigned SumJLW = 54;
  localparam int unsigned SumDW = 44;  // signed
  localparam int unsigned SumJDW = 55;  // signed

  // ln 2 * 2^38, for the exponent of the normalised |v|^2
  localparam logic [CordW-1:0] Ln2Q38 = 42'd190530846196;

  // Monitor phase codes of kudu_llrf's mon_phase_o.
  localparam logic [1:0] MonNone = 2'd0;
  localparam logic [1:0] MonDecay = 2'd3;

  // round(atan(2^-s) * 2^38), circular step s (shift s)
  localparam logic [CordW-1:0] AtanTab[CordSteps] = '{
      42'd215888603272,
      42'd127446484322,
      42'd67339222166,
      42'd34182440619,
      42'd17157551846,
      42'd8587140027,
      42'd4294617822,
      42'd2147439959,
      42'd1073736363,
      42'd536870229,
      42'd268435371,
      42'd134217717,
      42'd67108863,
      42'd33554432,
      42'd16777216,
      42'd8388608,
      42'd4194304,
      42'd2097152,
      42'd1048576,
      42'd524288,
      42'd262144,
      42'd131072,
      42'd65536,
      42'd32768,
      42'd16384,
      42'd8192,
      42'd4096,
      42'd2048,
      42'd1024,
      42'd512,
      42'd256,
      42'd128,
      42'd64,
      42'd32,
      42'd16,
      42'd8
  };

  // hyperbolic shifts; 4 and 13 repeat for convergence
  localparam logic [LeadW-1:0] HypShift[CordSteps] = '{
      6'd2,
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
      6'd35
  };

  // round(atanh(2^-HypShift[s]) * 2^38)
  localparam logic [CordW-1:0] AtanhTab[CordSteps] = '{
      42'd70207339137,
      42'd34540392015,
      42'd17202291381,
      42'd17202291381,
      42'd8592732434,
      42'd4295316873,
      42'd2147527340,
      42'd1073747285,
      42'd536871595,
      42'd268435541,
      42'd134217739,
      42'd67108865,
      42'd33554432,
      42'd33554432,
      42'd16777216,
      42'd8388608,
      42'd4194304,
      42'd2097152,
      42'd1048576,
      42'd524288,
      42'd262144,
      42'd131072,
      42'd65536,
      42'd32768,
      42'd16384,
      42'd8192,
      42'd4096,
      42'd2048,
      42'd1024,
      42'd512,
      42'd256,
      42'd128,
      42'd64,
      42'd32,
      42'd16,
      42'd8
  };

  // Threshold, fit window and lag; double-buffered, swapped at boundary_i.
  typedef struct packed {
    logic [MagW-1:0]   mag_min_sq;  // mask below this |v|^2 (0 acts as 1), LSB 2^-34
    logic [IndexW-1:0] fit_skip;    // decay samples j < fit_skip are not fitted
    logic [IndexW-1:0] fit_len;     // window length; 0 = to the end of the decay
    logic              lag2;        // 0: arg(v_k conj v_(k-1)); 1: arg(v_k conj v_(k-2)) / 2
  } cfg_t;

  // Exact least-squares sums and window counts of one pulse.
  typedef struct packed {
    logic [CountW-1:0]        n_fit;
    logic [CountW-1:0]        n_masked;
    logic [CountW-1:0]        n_sat;
    logic [SumJW-1:0]         sum_j;
    logic [SumJJW-1:0]        sum_jj;
    logic [SumLW-1:0]         sum_l;
    logic [SumJLW-1:0]        sum_jl;
    logic signed [SumDW-1:0]  sum_d;
    logic signed [SumJDW-1:0] sum_jd;
  } sums_t;

  // Per-pulse result record, held on result_o from its done_o.
  typedef struct packed {
    logic                     fit_ok;     // at least two samples fitted
    logic                     wh_sat;     // w_half_t clamped
    logic                     start_sat;  // dw_start clamped
    logic                     slope_sat;  // dw_slope clamped
    logic [CountW-1:0]        n_fit;
    logic [CountW-1:0]        n_masked;
    logic [CountW-1:0]        n_sat;
    logic signed [AngW-1:0]   w_half_t;   // E format
    logic signed [AngW-1:0]   dw_start;   // E format, the line at j = 0
    logic signed [AngW-1:0]   dw_slope;   // per sample, LSB 2^-46
    logic [SumJW-1:0]         sum_j;
    logic [SumJJW-1:0]        sum_jj;
    logic [SumLW-1:0]         sum_l;
    logic [SumJLW-1:0]        sum_jl;
    logic signed [SumDW-1:0]  sum_d;
    logic signed [SumJDW-1:0] sum_jd;
  } res_t;

endpackage
