bind dfh_gap_queue dfh_fifo_props #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .BOUND  (BYPASS ? 1 : 2),
    .READY  (1'b0)
) u_fifo_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (i_push),
    .i_push_ready(1'b1),
    .i_push_data (i_push_data),
    .i_pop       (i_pop),
    .i_pop_valid (o_pop_valid),
    .i_pop_data  (o_pop_data),
    .i_count     (o_count)
);
