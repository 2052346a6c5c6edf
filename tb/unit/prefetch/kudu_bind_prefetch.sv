// The formal flow's port properties of kudu_prefetch, run in every unit build.
bind kudu_prefetch kudu_props_prefetch #(
    .SLOT_W(SlotW)
) u_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_i        (start_i),
    .fb_en_i        (fb_en_i),
    .ff_en_i        (ff_en_i),
    .rd_req_valid_o (rd_req_valid_o),
    .rd_req_len_o   (rd_req_len_o),
    .rd_req_tag_o   (rd_req_tag_o),
    .rd_req_ready_i (rd_req_ready_i),
    .rd_beat_valid_i(rd_beat_valid_i),
    .rd_beat_tag_i  (rd_beat_tag_i),
    .pop_i          (pop_i),
    .entry_valid_o  (entry_valid_o),
    .reserved_q     (reserved_q),
    .landed_q       (landed_q),
    .enabled_q      (enabled_q),
    .stage_valid_q  (stage_valid_q)
);
