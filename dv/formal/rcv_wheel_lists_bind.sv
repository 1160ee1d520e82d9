bind dfh_rcv_wheel_lists dfh_rcv_wheel_lists_props #(
    .RECORDS  (RECORDS),
    .SLOT_BITS(SLOT_BITS)
) u_lists_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_op_valid (i_op_valid),
    .i_op_record(i_op_record),
    .i_op_remove(i_op_remove),
    .i_op_insert(i_op_insert),
    .i_op_target(i_op_target),
    .i_next     (next_r),
    .i_prev     (prev_r),
    .i_heads    (head_r),
    .i_due_head (due_head_r),
    .i_armed    (armed_r)
);
