bind dfh_rcv_wheel_lists dfh_rcv_wheel_lists_props #(
    .RECORDS  (RECORDS),
    .SLOT_BITS(SLOT_BITS)
) u_lists_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_op_valid     (i_op_valid),
    .i_op_record    (i_op_record),
    .i_op_remove    (i_op_remove),
    .i_op_insert    (i_op_insert),
    .i_op_target    (i_op_target),
    .i_next         (next_r),
    .i_prev         (prev_r),
    .i_due_head     (due_head_r),
    .i_armed        (armed_r),
    .i_level1_heads (g_level[0].head_r),
    .i_level1_filled(g_level[0].filled_r),
    .i_level2_heads (g_level[1].head_r),
    .i_level2_filled(g_level[1].filled_r),
    .i_level3_heads (g_level[2].head_r),
    .i_level3_filled(g_level[2].filled_r)
);
