bind dfh_gap_rel_queue dfh_gap_rel_queue_props #(
    .QUEUES    (QUEUES),
    .NODES     (NODES),
    .QUEUE_BITS(QUEUE_BITS),
    .GROUPS    (GROUPS),
    .STATE_W   (GROUP_STATE_W)
) u_rel_queue_props (
    .i_clk            (i_clk),
    .i_rst_n          (i_rst_n),
    .i_wake           (i_wake),
    .i_wake_queue     (i_wake_queue),
    .i_wake_anchor    (i_wake_anchor),
    .i_wake_appends   (i_wake_appends),
    .i_install        (install),
    .i_pop            (pop),
    .i_pop_queue      (pop_queue),
    .i_pop_head       (pop_head),
    .i_head_valid     (head_valid_r),
    .i_discard_head   (discard_head_r),
    .i_discard_anchor (discard_anchor_r),
    .i_discard_pops   (discard_pops_r),
    .i_group_write    (group_write),
    .i_group_state_nxt(group_state_nxt),
    .i_group_state_r  (group_state_r)
);
