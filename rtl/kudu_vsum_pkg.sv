// kudu_vsum shared definitions: channel count, coefficient and offset formats,
// pipeline constants and the configuration struct (shadow and active sets).
package kudu_vsum_pkg;

  localparam int unsigned NumCh = 8;  // cavity probes
  localparam int unsigned LaneCh = 4;  // channels sharing one complex multiplier
  localparam int unsigned NumLanes = NumCh / LaneCh;
  localparam int unsigned CoefW = 20;  // calibration coefficient component, Q3.17
  localparam int unsigned CoefFrac = 17;
  localparam int unsigned OffW = 18;  // sum offset component, Q1.17
  localparam int unsigned OffFrac = 17;
  localparam int unsigned SatCountW = 16;
  localparam int unsigned Latency = 12;  // strobe to if_o and the monitors
  localparam int unsigned MinStrobeGap = 16;  // fewest cycles between two strobes
  localparam int unsigned MinDataW = 16;
  localparam int unsigned MaxDataW = 18;
  // Sum width over the product width: three bits for eight terms; the offset fits
  // in the margin the product bound leaves.
  localparam int unsigned SumGuard = 3;

  typedef struct packed {
    logic signed [CoefW-1:0] re;
    logic signed [CoefW-1:0] im;
  } vsum_coef_t;

  // One set of calibration settings; cfg_i is the shadow copy, active_o the one in use.
  typedef struct packed {
    logic [NumCh-1:0]       ch_en;
    logic signed [OffW-1:0] offset_re;
    logic signed [OffW-1:0] offset_im;
    vsum_coef_t [NumCh-1:0] coef;
  } vsum_cfg_t;

endpackage
