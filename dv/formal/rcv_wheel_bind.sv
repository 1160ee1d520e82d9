bind dfh_rcv_wheel dfh_rcv_wheel_props #(
    .RECORDS  (RECORDS),
    .SLOT_BITS(SLOT_BITS)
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
    .i_close_record (upd_record),
    .i_place        (op_valid && op_insert),
    .i_place_record (op_record),
    .i_place_level  (op_target[PLACE_W-1-:2]),
    .i_armed        (armed),
    .i_open         (rec_valid_r),
    .i_walk_held    (walk_held),
    .i_walk_dead    (u_walk.walk_dead_r),
    .i_walk_record  (walk_record),
    .i_walk_state   (u_walk.walk_r),
    .i_walk_act     (u_walk.walk_act_r),
    .i_walk_insert  (walk_insert)
);
