bind dfh_gap_pick dfh_gap_pick_check #(
    .WIDTH(WIDTH)
) u_pick_check (
    .i_clk    (tb_dfh_gap.clk),
    .i_request(i_request),
    .i_start  (i_start),
    .i_valid  (o_valid),
    .i_index  (o_index)
);
