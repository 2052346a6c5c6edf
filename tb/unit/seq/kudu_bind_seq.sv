// The formal flow's port properties of kudu_sequencer, run in the unit build;
// the unit's next sample kind and run flag feed the inductive links.
bind kudu_sequencer kudu_props_sequencer u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pre_tick_i(pre_tick_i),
    .load_active_o(load_active_o),
    .phase_o(phase_o),
    .adc_delay_o(adc_delay_o),
    .role_o(role_o),
    .kind_slope_i((next_kind_q == KindFill) ? kudu_pkg::SlopeFill :
                  (next_kind_q == KindFlat) ? kudu_pkg::SlopeFlat : kudu_pkg::SlopeNone),
    .run_i(run_q)
);
