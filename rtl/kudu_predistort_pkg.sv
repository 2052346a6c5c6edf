// kudu_predistort shared definitions: the configuration struct and the fixed
// constants of the predistortion pipeline.
package kudu_predistort_pkg;

  localparam int unsigned FracW = 17;  // interpolation fraction f, unsigned
  localparam int unsigned EntryIntBits = 3;  // table entries are Q3.(DATA_W-3)
  localparam int unsigned Latency = 12;  // in_valid_i to out_valid_o
  localparam int unsigned ReadCycle = 3;  // the sample's table read, after in_valid_i
  localparam int unsigned CountW = 16;  // saturated-sample count, saturating

  // Settings of one pulse; copied from the shadow (cfg_i) at each boundary.
  typedef struct packed {logic bypass;} cfg_t;

  // Until the host sets its own, the drive passes through untouched.
  localparam cfg_t CfgReset = '{bypass: 1'b1};

endpackage
