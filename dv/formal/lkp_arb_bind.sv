bind dfh_lkp dfh_lkp_arb_props #(
    .PORTS(dfh_pkg::NUM_PORTS)
) u_arb_props (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .i_valid    (i_sum_valid),
    .i_ready    (o_sum_ready),
    .i_stall    (i_stall),
    .i_free_slot(!running_r || (slot_r == FREE_SLOT))
);
