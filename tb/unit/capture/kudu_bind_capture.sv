// The formal flow's port properties of kudu_capture's status write, run in
// every unit build; the unit's own state feeds the inductive links.
bind kudu_capture kudu_props_capture #(
    .AXI_AW(AXI_AW),
    .SLOT_W(SlotW)
) u_props (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .stat_req_i(stat_req_i),
    .stat_addr_i(stat_addr_i),
    .stat_rec_i(stat_rec_i),
    .idle_o(idle_o),
    .wr_req_valid_o(wr_req_valid_o),
    .wr_req_addr_o(wr_req_addr_o),
    .wr_req_len_o(wr_req_len_o),
    .wr_req_ready_i(wr_req_ready_i),
    .wr_data_valid_o(wr_data_valid_o),
    .wr_data_o(wr_data_o),
    .wr_data_last_o(wr_data_last_o),
    .wr_data_ready_i(wr_data_ready_i),
    .stat_done_o(stat_done_o),
    .quiet_i((count_q == '0) && (cap_outstanding_q == '0)),
    .pending_i(stat_pending_q),
    .int_addr_i(stat_addr_q),
    .int_rec_i(stat_rec_q),
    .st_idle_i(state_q == WsIdle),
    .st_req_i(state_q == WsReqStat),
    .st_data_i(state_q == WsDataStat),
    .st_resp_i(state_q == WsStatResp),
    .beats_loaded_i(beats_loaded_q),
    .burst_beats_i(burst_beats_q),
    .st_any_req_i((state_q == WsReqU) || (state_q == WsReqV) || (state_q == WsReqStat)),
    .st_any_data_i((state_q == WsDataU) || (state_q == WsDataV) || (state_q == WsDataStat))
);
