// Double-buffer control: which table bank and which settings are active. The
// banks and the settings change only at the boundary strobe, so a pulse never
// mixes two sets; a swap needs a host commit since the last boundary.
module kudu_predistort_bank
  import kudu_predistort_pkg::*;
(
    input  logic clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic boundary_i,
    input  logic commit_i,
    input  cfg_t cfg_i,
    output logic active_bank_o,
    output logic swap_pending_o,
    output logic table_valid_o,
    output cfg_t active_cfg_o
);

  logic active_bank_q;
  logic swap_pending_q;
  logic table_valid_q;
  cfg_t active_cfg_q;
  logic swap_wanted;

  // A commit in the boundary's own cycle is taken by that boundary.
  assign swap_wanted = swap_pending_q || commit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_bank_q  <= 1'b0;
      swap_pending_q <= 1'b0;
      table_valid_q  <= 1'b0;
      active_cfg_q   <= CfgReset;
    end else if (boundary_i) begin
      active_cfg_q   <= cfg_i;
      swap_pending_q <= 1'b0;
      if (swap_wanted) begin
        active_bank_q <= !active_bank_q;
        table_valid_q <= 1'b1;
      end
    end else begin
      swap_pending_q <= swap_wanted;
    end
  end

  assign active_bank_o  = active_bank_q;
  assign swap_pending_o = swap_pending_q;
  assign table_valid_o  = table_valid_q;
  assign active_cfg_o   = active_cfg_q;

`ifndef SYNTHESIS
  // One edge out of reset: no check below compares with, or waits across, a
  // cycle before a reset, however short.
  logic past_valid_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end
  a_bank_changes_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && active_bank_q != $past(
      active_bank_q
  ) |-> $past(
      boundary_i && swap_wanted
  ));
  a_cfg_changes_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && active_cfg_q != $past(
      active_cfg_q
  ) |-> $past(
      boundary_i
  ));
  a_swap_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && $past(
      boundary_i && swap_wanted
  ) |-> active_bank_q != $past(
      active_bank_q
  ) && table_valid_q);
  a_commit_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_i && !boundary_i |=> !past_valid_q || swap_pending_q);
  a_table_valid_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    table_valid_q |=> !past_valid_q || table_valid_q);
  a_inputs_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({boundary_i, commit_i}));
`endif

endmodule
