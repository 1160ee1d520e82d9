bind dfh_buf_alloc dfh_buf_cells_props u_cells_props (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_init_done  (init_done_r),
    .i_init_cell  (init_cell_r),
    .i_cell_valid (offer_valid_r),
    .i_cell_bank  (offer_cell_r[CELL_ID_W-1-:BANK_SEL_W]),
    .i_cell_take  (i_cell_take),
    .i_spare_valid(spare_valid_r),
    .i_spare_bank (spare_cell_r[CELL_ID_W-1-:BANK_SEL_W]),
    .i_spare_take (i_spare_take),
    .i_free_valid (i_free_valid),
    .i_free_bank  (i_free_cell[CELL_ID_W-1-:BANK_SEL_W]),
    .i_bank_cells (bank_cells_r),
    .i_list_count (list_count),
    .i_free_cells (o_free_cells),
    .i_list_pop   (list_pop),
    .i_spare_fill (spare_fill),
    .i_offer_fill (offer_fill)
);

bind dfh_buf_fifo dfh_buf_fifo_count_props #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_count_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_count          (count_r),
    .i_count_less     (count_less_r),
    .i_stored         (stored_r),
    .i_read_pending   (read_pending_r),
    .i_head_count     (head_count_r),
    .i_head_count_less(head_count_less_r)
);
