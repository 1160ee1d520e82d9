module dfh_lkp_arb_wrap
  import dfh_pkg::*;
(
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic         [NUM_PORTS-1:0] i_sum_valid,
    input pkt_summary_t [NUM_PORTS-1:0] i_sum,
    input logic                         i_stall,
    input logic                         i_cmd_valid,
    input lkp_cmd_t                     i_cmd
);

  logic [NUM_PORTS-1:0] o_sum_ready;
  logic [NUM_PORTS-1:0] held_r;

  // start in reset, which only an initial value can pin down in a proof
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    held_r  <= i_rst_n ? (i_sum_valid & ~o_sum_ready) : '0;
  end

  // the ports keep a summary offered until it is taken
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rst_n) assume ((held_r & ~i_sum_valid) == '0);
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dfh_lkp u_lkp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (),
      .i_sum_valid  (i_sum_valid),
      .o_sum_ready  (o_sum_ready),
      .i_sum        (i_sum),
      .i_stall      (i_stall),
      .o_res_valid  (),
      .o_res        (),
      .i_cmd_valid  (i_cmd_valid),
      .o_cmd_ready  (),
      .i_cmd        (i_cmd),
      .o_reply_valid(),
      .o_reply      (),
      .o_entries    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
