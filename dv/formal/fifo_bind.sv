bind dfh_fifo dfh_fifo_props #(
    .WIDTH  (WIDTH),
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W),
    .BOUND  (0),
    .READY  (1'b1)
) u_fifo_props (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_push      (i_push_valid && o_push_ready),
    .i_push_ready(o_push_ready),
    .i_push_data (i_push_data),
    .i_pop       (i_pop_ready && o_pop_valid),
    .i_pop_valid (o_pop_valid),
    .i_pop_data  (o_pop_data),
    .i_count     (o_count)
);
