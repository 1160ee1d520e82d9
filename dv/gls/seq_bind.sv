bind dfh_seq dfh_gls_probe #(
    .PKT_W    ($bits(i_pkt)),
    .CELL_W   ($bits(i_cell)),
    .REC_W    ($bits(i_rec)),
    .TAG_W    ($bits(i_rec_tag)),
    .CTRL_W   ($bits(i_ctrl)),
    .POP_W    ($bits(i_pop_count)),
    .FREED_W  ($bits(i_freed_cells)),
    .CHANNEL_W($bits(i_pop_channel)),
    .DEC_W    ($bits(o_dec)),
    .DLV_W    ($bits(o_dlv)),
    .CNT_W    ($bits(o_cnt)),
    .STATUS_W ($bits(o_status)),
    .CMD_W    ($bits(o_gap_cmd)),
    .HOLD_W   ($bits(o_hold)),
    .UPDATES  ($bits(o_gap_upd_valid)),
    .UPD_W    ($bits(o_gap_upd) / $bits(o_gap_upd_valid))
) u_gls_probe (
    .*
);
