module dfh_fifo_wrap #(
    parameter int WIDTH = 4,
    parameter int DEPTH = 4
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push_valid,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop_ready
);

  localparam int COUNT_W = $clog2(DEPTH + 1);

  logic o_push_ready;
  logic o_pop_valid;
  logic [WIDTH-1:0] o_pop_data;
  logic [COUNT_W-1:0] o_count;

  // start in reset, which only an initial value can pin down in a proof
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  always_comb begin
    if (first_r) assume (!i_rst_n);
  end

`ifdef BUF_FIFO
  dfh_buf_fifo #(
`else
  dfh_fifo #(
`endif
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_push_valid),
      .o_push_ready(o_push_ready),
      .i_push_data (i_push_data),
      .o_pop_valid (o_pop_valid),
      .i_pop_ready (i_pop_ready),
      .o_pop_data  (o_pop_data),
      .o_count     (o_count)
  );

endmodule
