// kudu_lsq pulse and range control: active set, the monitor sample's row
// decision, pulse open and close, per-pulse flags, and the done timing.
module kudu_lsq_ctrl
  import kudu_lsq_pkg::*;
(
    input  logic                     clk_i,
    // The assertions' disable iff samples the reset on the clock; the design
    // itself uses it only as an asynchronous reset.
    /* verilator lint_off SYNCASYNCNET */
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  lsq_cfg_t                 cfg_i,
    input  logic                     boundary_i,
    input  logic                     busy_i,
    input  logic                     mon_valid_i,
    input  logic signed [ DataW-1:0] mon_u_i_i,
    input  logic signed [ DataW-1:0] mon_u_q_i,
    input  logic signed [ DataW-1:0] mon_v_i_i,
    input  logic signed [ DataW-1:0] mon_v_q_i,
    input  logic        [IndexW-1:0] mon_index_i,
    input  logic        [       1:0] mon_phase_i,
    input  logic                     mon_first_i,
    input  logic                     mon_last_i,
    output logic                     row_start_o,
    output logic                     row_first_o,
    output logic        [IndexW-1:0] row_n_o,
    output logic        [       3:0] row_shift_o,
    output logic signed [ DataW-1:0] row_vr_o,
    output logic signed [ DataW-1:0] row_vi_o,
    output logic signed [ DataW-1:0] row_vpr_o,
    output logic signed [ DataW-1:0] row_vpi_o,
    output logic signed [ DataW-1:0] row_ur_o,
    output logic signed [ DataW-1:0] row_ui_o,
    output logic                     fire_o,
    output lsq_meta_t                fire_meta_o,
    output lsq_cfg_t                 active_o
);

  localparam int unsigned CntW = $clog2(RowBusy + 1);

  // Active set and the set of the previous cycle (the one a registered sample saw).
  lsq_cfg_t active_q;
  lsq_cfg_t sample_cfg_q;

  // The monitor sample, registered in its valid cycle.
  logic sample_valid_q;
  logic signed [DataW-1:0] sample_ur_q;
  logic signed [DataW-1:0] sample_ui_q;
  logic signed [DataW-1:0] sample_vr_q;
  logic signed [DataW-1:0] sample_vi_q;
  logic [IndexW-1:0] sample_index_q;
  logic [1:0] sample_phase_q;
  logic sample_first_q;
  logic sample_last_q;
  logic boundary_q;
  logic busy_now_q;
  logic busy_before_q;

  // Pulse state.
  logic pulse_open_q;
  logic range_started_q;
  logic [IndexW-1:0] first_index_q;
  logic [RowsW-1:0] rows_q;
  lsq_flags_t flags_q;
  logic [IndexW-1:0] prev_index_q;
  logic [1:0] prev_phase_q;
  logic signed [DataW-1:0] prev_ur_q;
  logic signed [DataW-1:0] prev_ui_q;
  logic signed [DataW-1:0] prev_vr_q;
  logic signed [DataW-1:0] prev_vi_q;

  // Datapath occupancy and the close waiting for its done.
  logic [CntW-1:0] busy_cnt_q;
  logic pend_q;
  lsq_meta_t pend_meta_q;

  // Decision of this cycle.
  logic take;
  logic overrun_now;
  logic open_next;
  logic started_next;
  logic [IndexW-1:0] first_index_next;
  logic [RowsW-1:0] rows_next;
  lsq_flags_t flags_next;
  logic update_prev;
  logic row_now;
  logic row_first_now;
  logic [IndexW-1:0] row_n_now;
  logic close_now;
  logic close_aborted;
  lsq_meta_t close_meta;
  logic fire;

  logic [1:0] want_phase;
  logic [1:0] u_phase;
  logic [IndexW:0] win_end;
  logic [IndexW:0] win_last;
  logic [IndexW:0] index_succ;
  logic in_window;
  logic in_range;
  logic contiguous;
  logic [3:0] span_shift;
  logic busy_fall;

  always_comb begin
    // The window ignores the phase.
    unique case (sample_cfg_q.range_sel)
      RangeDecay:  want_phase = MonDecay;
      RangeFill:   want_phase = MonFill;
      RangeFlat:   want_phase = MonFlat;
      RangeWindow: want_phase = MonDecay;
    endcase
  end

  assign u_phase = sample_cfg_q.u_lag ? prev_phase_q : sample_phase_q;
  assign win_end = {1'b0, sample_cfg_q.win_start} + {1'b0, sample_cfg_q.win_len};
  assign win_last = win_end - (IndexW + 1)'(1);
  assign in_window = (sample_index_q >= sample_cfg_q.win_start) &&
      ({1'b0, sample_index_q} < win_end);
  assign in_range = (sample_cfg_q.range_sel == RangeWindow) ? in_window : (u_phase == want_phase);
  assign index_succ = {1'b0, prev_index_q} + (IndexW + 1)'(1);
  assign contiguous = (index_succ == {1'b0, sample_index_q});
  assign span_shift = (sample_cfg_q.base_shift > 4'(MaxShift)) ? 4'(MaxShift) :
      sample_cfg_q.base_shift;
  assign busy_fall = busy_before_q && !busy_now_q;

  // A sample while the datapath still works on a row is ignored whole.
  assign overrun_now = sample_valid_q && (busy_cnt_q != '0);
  assign take = sample_valid_q && !overrun_now;

  // The rules of the specification's section 5.4, in their order.
  always_comb begin
    open_next = pulse_open_q;
    started_next = range_started_q;
    first_index_next = first_index_q;
    rows_next = rows_q;
    flags_next = flags_q;
    update_prev = 1'b0;
    row_now = 1'b0;
    row_first_now = 1'b0;
    row_n_now = '0;
    close_now = 1'b0;
    close_aborted = 1'b0;
    if (overrun_now && pulse_open_q) begin
      flags_next.overrun = 1'b1;
    end
    if (take) begin
      if (sample_first_q) begin
        if (pulse_open_q) begin
          flags_next.seq_err = 1'b1;
        end else if (sample_cfg_q.enable) begin
          open_next = 1'b1;
          started_next = 1'b0;
          first_index_next = '0;
          rows_next = '0;
          flags_next = '0;
          update_prev = 1'b1;
          if (sample_last_q) begin
            close_now = 1'b1;
          end
        end
      end else if (pulse_open_q) begin
        update_prev = 1'b1;
        if (!contiguous) begin
          flags_next.seq_err = 1'b1;
        end else if (in_range) begin
          if (!range_started_q) begin
            started_next = 1'b1;
            first_index_next = sample_index_q;
          end
          row_n_now = sample_index_q - first_index_next;
          if (rows_q < RowsW'(MaxRows)) begin
            row_now = 1'b1;
            row_first_now = (rows_q == '0);
            rows_next = rows_q + RowsW'(1);
            if ((row_n_now >> span_shift) != '0) begin
              flags_next.base_clip = 1'b1;
            end
          end else begin
            flags_next.row_limit = 1'b1;
          end
          if ((sample_cfg_q.range_sel == RangeWindow) && ({1'b0, sample_index_q} == win_last)) begin
            close_now = 1'b1;
          end
        end else if (range_started_q) begin
          close_now = 1'b1;
        end
        if (sample_last_q) begin
          close_now = 1'b1;
        end
      end
    end
    if (close_now) begin
      open_next = 1'b0;
    end else if (open_next && (boundary_q || busy_fall)) begin
      close_now = 1'b1;
      close_aborted = 1'b1;
      open_next = 1'b0;
    end
  end

  always_comb begin
    close_meta = '0;
    close_meta.flags = flags_next;
    close_meta.flags.aborted = close_aborted;
    close_meta.range_sel = sample_cfg_q.range_sel;
    close_meta.u_lag = sample_cfg_q.u_lag;
    close_meta.base_shift = sample_cfg_q.base_shift;
    close_meta.rows = rows_next;
    close_meta.first_index = started_next ? first_index_next : '0;
  end

  // A waiting close is answered once the last row's sums are complete.
  assign fire = pend_q && (busy_cnt_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= '0;
      sample_cfg_q <= '0;
      sample_valid_q <= 1'b0;
      sample_index_q <= '0;
      sample_phase_q <= '0;
      sample_first_q <= 1'b0;
      sample_last_q <= 1'b0;
      boundary_q <= 1'b0;
      busy_now_q <= 1'b0;
      busy_before_q <= 1'b0;
    end else begin
      if (boundary_i) begin
        active_q <= cfg_i;
      end
      sample_cfg_q   <= active_q;
      sample_valid_q <= mon_valid_i;
      if (mon_valid_i) begin
        sample_index_q <= mon_index_i;
        sample_phase_q <= mon_phase_i;
        sample_first_q <= mon_first_i;
        sample_last_q  <= mon_last_i;
      end
      boundary_q <= boundary_i;
      busy_now_q <= busy_i;
      busy_before_q <= busy_now_q;
    end
  end

  // Sample data: qualified by sample_valid_q.
  always_ff @(posedge clk_i) begin
    if (mon_valid_i) begin
      sample_ur_q <= mon_u_i_i;
      sample_ui_q <= mon_u_q_i;
      sample_vr_q <= mon_v_i_i;
      sample_vi_q <= mon_v_q_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_open_q <= 1'b0;
      range_started_q <= 1'b0;
      first_index_q <= '0;
      rows_q <= '0;
      flags_q <= '0;
      prev_index_q <= '0;
      prev_phase_q <= '0;
      busy_cnt_q <= '0;
      pend_q <= 1'b0;
      pend_meta_q <= '0;
      row_start_o <= 1'b0;
      row_first_o <= 1'b0;
      row_n_o <= '0;
      row_shift_o <= '0;
    end else begin
      pulse_open_q <= open_next;
      range_started_q <= started_next;
      first_index_q <= first_index_next;
      rows_q <= rows_next;
      flags_q <= flags_next;
      if (update_prev) begin
        prev_index_q <= sample_index_q;
        prev_phase_q <= sample_phase_q;
      end
      if (row_now) begin
        busy_cnt_q <= CntW'(RowBusy);
      end else if (busy_cnt_q != '0) begin
        busy_cnt_q <= busy_cnt_q - CntW'(1);
      end
      if (close_now) begin
        pend_q <= 1'b1;
        pend_meta_q <= close_meta;
      end else if (fire) begin
        pend_q <= 1'b0;
      end
      row_start_o <= row_now;
      row_first_o <= row_first_now;
      if (row_now) begin
        row_n_o <= row_n_now;
        row_shift_o <= span_shift;
      end
    end
  end

  // Row and previous-sample data: qualified by pulse_open_q and row_start_o.
  always_ff @(posedge clk_i) begin
    if (update_prev) begin
      prev_ur_q <= sample_ur_q;
      prev_ui_q <= sample_ui_q;
      prev_vr_q <= sample_vr_q;
      prev_vi_q <= sample_vi_q;
    end
    if (row_now) begin
      row_vr_o  <= sample_vr_q;
      row_vi_o  <= sample_vi_q;
      row_vpr_o <= prev_vr_q;
      row_vpi_o <= prev_vi_q;
      row_ur_o  <= sample_cfg_q.u_lag ? prev_ur_q : sample_ur_q;
      row_ui_o  <= sample_cfg_q.u_lag ? prev_ui_q : sample_ui_q;
    end
  end

  assign fire_o = fire;
  assign fire_meta_o = pend_meta_q;
  assign active_o = active_q;

`ifndef SYNTHESIS
  // Checks that look one cycle back start one cycle after reset, so a value
  // from before reset is never compared.
  logic past_valid_q;
  lsq_cfg_t active_before_q;
  logic boundary_before_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      active_before_q <= '0;
      boundary_before_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      active_before_q <= active_q;
      boundary_before_q <= boundary_i;
    end
  end
  // A new close never finds another one waiting that is not answered now.
  a_one_close_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) close_now |-> (!pend_q || fire));
  // No row starts while a close is answered: its sums would be cut.
  a_no_row_at_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fire |-> !row_now);
  // Rows belong to an open pulse.
  a_row_in_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_now |-> pulse_open_q);
  // The active set changes only in the cycle after a boundary strobe.
  a_swap_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (past_valid_q && active_q != active_before_q) |-> boundary_before_q);
  // Bad input the record flags: a sample while the datapath still works on a row.
  c_overrun :
  cover property (@(posedge clk_i) disable iff (!rst_ni) overrun_now);
  a_known_inputs :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({mon_valid_i, boundary_i}));
`endif

endmodule
