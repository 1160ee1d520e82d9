module dfh_buf_fifo_count_props #(
    parameter int DEPTH   = 256,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic [COUNT_W-1:0] i_count,
    input logic [COUNT_W-1:0] i_count_less,
    input logic [COUNT_W-1:0] i_stored,
    input logic               i_read_pending,
    input logic [        2:0] i_head_count,
    input logic [        2:0] i_head_count_less
);

  a_count_split :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_count) == 32'(i_stored) + 32'(i_read_pending) + 32'(i_head_count));

  a_count_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_count) <= DEPTH);

  a_count_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(i_head_count) + 32'(i_read_pending) <= 3);

  a_count_less :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_count_less == i_count - 1'b1) && (i_head_count_less == i_head_count - 1'b1));

endmodule
