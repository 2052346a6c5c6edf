// Types and constants of kudu_interlock, the quench and field-limit interlock:
// the configuration struct, the trip causes and the monitor phase codes.
package kudu_interlock_pkg;

  localparam int unsigned DataW = 18;  // monitor u and v components, Q1.17
  localparam int unsigned MagW = 2 * DataW;  // squared magnitude, LSB 2^-34
  localparam int unsigned RatioW = 18;  // ratio thresholds, Q0.18
  localparam int unsigned CountW = 8;  // run lengths
  localparam int unsigned QuietW = 24;  // quiet time of the clear, clock cycles
  localparam int unsigned IndexW = 16;  // monitor sample index
  localparam int unsigned TripCountW = 16;  // trips since reset
  localparam int unsigned TripLatency = 4;  // mon_valid_i to trip_o, cycles
  localparam int unsigned RatioSpacing = 3;  // cycles between samples for a ratio check

  // Monitor phase codes of kudu_llrf's mon_phase_o.
  localparam logic [1:0] MonNone = 2'd0;
  localparam logic [1:0] MonFill = 2'd1;
  localparam logic [1:0] MonFlattop = 2'd2;
  localparam logic [1:0] MonDecay = 2'd3;

  // Trip causes; on one sample the lowest code wins.
  typedef enum logic [2:0] {
    CauseNone  = 3'd0,
    CauseField = 3'd1,
    CauseDrive = 3'd2,
    CauseDecay = 3'd3,
    CauseFall  = 3'd4
  } cause_e;

  // Limits and run lengths; double-buffered, swapped at boundary_i.
  typedef struct packed {
    logic              field_en;       // field-limit cause on
    logic              drive_en;       // drive-limit cause on
    logic              decay_en;       // decay-quench cause on
    logic              fall_en;        // fill/flattop-quench cause on
    logic [MagW-1:0]   field_lim_sq;   // |v|^2 at or above this hits
    logic [MagW-1:0]   drive_lim_sq;   // |u|^2 at or above this hits
    logic [MagW-1:0]   fall_drive_sq;  // |u|^2 level that arms the fall check
    logic [MagW-1:0]   ratio_min_sq;   // |v_(k-1)|^2 floor of both ratio checks
    logic [RatioW-1:0] decay_ratio;    // decay threshold, Q0.18
    logic [RatioW-1:0] fall_ratio;     // fill/flattop threshold, Q0.18
    logic [CountW-1:0] field_count;    // run lengths; 0 acts as 1
    logic [CountW-1:0] drive_count;
    logic [CountW-1:0] decay_count;
    logic [CountW-1:0] fall_count;
    logic [QuietW-1:0] clear_quiet;    // cycles without a hit before a clear releases; 0 acts as 1
  } cfg_t;

endpackage
