bind dfh_seq dfh_seq_quota_props u_quota_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_rd_valid   (o_gap_rd_valid),
    .i_rd_channel (o_gap_rd_channel),
    .i_freed_cells(i_freed_cells),
    .i_cell_take  (o_cell_take),
    .i_channel    (s3_pkt.channel),
    .i_payload_len(s3_pkt.payload_len),
    .i_quota_cells(s3_pkt.cfg.quota_cells)
);
