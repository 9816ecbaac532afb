bind mfh_ctb ctb_track_monitor #(
    .SLOTS     (SLOTS),
    .WRITE_ROWS(WRITE_ROWS),
    .LANES_P   (LANES_P),
    .MAX_K_P   (MAX_K_P),
    .RE_W_P    (RE_W_P),
    .KS_W_P    (KS_W_P)
) u_track_monitor (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot_state_i   (slot_state_o),
    .wr_valid_i     (wr_valid_i),
    .wr_slot_i      (wr_slot_i),
    .wr_layer_i     (wr_layer_i),
    .wr_k_i         (wr_k_i),
    .wr_lane_en_i   (wr_lane_en_i),
    .wr_data_i      (wr_data_i),
    .wr_discard_i   (wr_discard_o),
    .rd_valid_i     (rd_valid_i),
    .rd_ready_i     (rd_ready_o),
    .rd_slot_i      (rd_slot_i),
    .rd_layer_i     (rd_layer_i),
    .rd_k_i         (rd_k_i),
    .rd_data_i      (rd_data_o),
    .rd_data_valid_i(rd_data_valid_o),
    .rd_data_ready_i(rd_data_ready_i),
    .rd_discard_i   (rd_discard_o)
);
