bind dfh_rcv_wheel dfh_rcv_wheel_props #(
    .RECORDS(RECORDS)
) u_wheel_props (
    .i_clk          (i_clk),
    .i_rst_n        (i_rst_n),
    .i_now_us       (i_now_us),
    .i_arm          (upd_open || (walk_expire && walk_insert)),
    .i_arm_record   (row_wr_addr),
    .i_arm_deadline (row_wr_data.timer.deadline),
    .i_expire       (walk_expire),
    .i_expire_again (walk_insert),
    .i_expire_record(walk_record),
    .i_close        (upd_close),
    .i_close_record (upd_record)
);
