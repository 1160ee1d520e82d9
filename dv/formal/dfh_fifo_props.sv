module dfh_fifo_props #(
    parameter int WIDTH   = 32,
    parameter int DEPTH   = 4,
    parameter int COUNT_W = $clog2(DEPTH + 1),
    parameter int BOUND   = 1,
    parameter bit READY   = 1'b1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_push,
    input logic               i_push_ready,
    input logic [  WIDTH-1:0] i_push_data,
    input logic               i_pop,
    input logic               i_pop_valid,
    input logic [  WIDTH-1:0] i_pop_data,
    input logic [COUNT_W-1:0] i_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int WAIT_W = $clog2(BOUND + 2);

  logic [WIDTH-1:0] model_r[DEPTH];
  logic [PTR_W-1:0] model_wr_r;
  logic [PTR_W-1:0] model_rd_r;
  logic [COUNT_W:0] model_count_r;
  logic [WAIT_W-1:0] wait_r;
  logic [WIDTH-1:0] model_head;
  logic accepted;
  logic taken;

  assign accepted = i_push && (model_count_r < (COUNT_W + 1)'(DEPTH));
  assign taken = i_pop && (model_count_r != '0);
  assign model_head = model_r[model_rd_r];

  // reference queue
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_wr_r    <= '0;
      model_rd_r    <= '0;
      model_count_r <= '0;
    end else begin
      if (accepted) begin
        model_wr_r <= (32'(model_wr_r) == DEPTH - 1) ? '0 : model_wr_r + 1'b1;
      end
      if (taken) begin
        model_rd_r <= (32'(model_rd_r) == DEPTH - 1) ? '0 : model_rd_r + 1'b1;
      end
      model_count_r <= model_count_r + (COUNT_W + 1)'(accepted) - (COUNT_W + 1)'(taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accepted) begin
      model_r[model_wr_r] <= i_push_data;
    end
  end

  // cycles that a stored entry has waited to show at the head
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
    end else if ((model_count_r != '0) && !i_pop_valid) begin
      wait_r <= (32'(wait_r) > BOUND) ? wait_r : wait_r + 1'b1;
    end else begin
      wait_r <= '0;
    end
  end

  a_fifo_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !READY || (i_push_ready == (model_count_r < (COUNT_W + 1)'(DEPTH))));

  a_fifo_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_push || (model_count_r < (COUNT_W + 1)'(DEPTH)));

  a_fifo_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || i_pop_valid);

  a_fifo_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_pop_valid || ((model_count_r != '0) && (i_pop_data == model_head)));

  a_fifo_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (COUNT_W + 1)'(i_count) == model_count_r);

  a_fifo_progress :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(wait_r) <= BOUND);

endmodule
