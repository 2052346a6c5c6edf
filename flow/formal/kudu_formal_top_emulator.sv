// Formal stand-in for kudu_emulator in the top-level proofs: the update timing
// is kept (busy in cycles 1 to 40 after upd_i, v_valid_o in cycle 41, updates
// taken only while idle); the IF sample, the field and the flags are free
// values. Formal only; the file is never synthesized or simulated.
module kudu_emulator #(
    parameter int unsigned DATA_W  = 18,
    parameter int unsigned STATE_W = 32
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     upd_i,
    input  logic                     first_i,
    input  logic        [       1:0] if_phase_i,
    input  logic signed [DATA_W-1:0] drive_re_i,
    input  logic signed [DATA_W-1:0] drive_im_i,
    input  logic signed [DATA_W-1:0] beam_re_i,
    input  logic signed [DATA_W-1:0] beam_im_i,
    input  logic signed [      31:0] coef_a_i,
    input  logic signed [      31:0] coef_b_i,
    input  logic signed [      31:0] f_re_i,
    input  logic signed [      31:0] f_im_i,
    output logic                     busy_o,
    output logic signed [DATA_W-1:0] if_o,
    output logic                     v_valid_o,
    output logic signed [DATA_W-1:0] v_re_o,
    output logic signed [DATA_W-1:0] v_im_o,
    output logic                     state_sat_o,
    output logic                     out_sat_o
);

  localparam int unsigned BusyCycles = 40;  // the emulator's UpdLatency - 1
  localparam int unsigned CountW = $clog2(BusyCycles + 1);
  localparam logic [CountW-1:0] LastBusy = CountW'(BusyCycles);

  logic                     busy_q;
  logic                     v_valid_q;
  logic        [CountW-1:0] count_q;

  // Left undriven on purpose: the formal flow drives them with free values.
  (* anyseq *)logic signed [DATA_W-1:0] free_if;
  (* anyseq *)logic signed [DATA_W-1:0] free_v_re;
  (* anyseq *)logic signed [DATA_W-1:0] free_v_im;
  (* anyseq *)logic                     free_state_sat;
  (* anyseq *)logic                     free_out_sat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      v_valid_q <= 1'b0;
      count_q   <= '0;
    end else begin
      v_valid_q <= 1'b0;
      if (!busy_q) begin
        if (upd_i) begin
          busy_q  <= 1'b1;
          count_q <= CountW'(1);
        end
      end else if (count_q == LastBusy) begin
        busy_q    <= 1'b0;
        v_valid_q <= 1'b1;
      end else begin
        count_q <= count_q + CountW'(1);
      end
    end
  end

  assign busy_o      = busy_q;
  assign v_valid_o   = v_valid_q;
  assign if_o        = free_if;
  assign v_re_o      = free_v_re;
  assign v_im_o      = free_v_im;
  assign state_sat_o = free_state_sat;
  assign out_sat_o   = free_out_sat;

endmodule
