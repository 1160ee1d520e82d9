module dfh_gap_queue_wrap #(
    parameter int WIDTH  = 4,
    parameter int DEPTH  = 4,
    parameter bit BYPASS = 1'b0
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic             i_push,
    input logic [WIDTH-1:0] i_push_data,
    input logic             i_pop
);

  localparam int COUNT_W = $clog2(DEPTH + 4);

  logic o_pop_valid;
  logic [WIDTH-1:0] o_pop_data;
  logic [COUNT_W-1:0] o_count;

  // start in reset, which only an initial value can pin down in a proof
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // the users push only below the depth and pop only a valid head
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_push || (32'(o_count) < DEPTH));
      assume (!i_pop || o_pop_valid);
    end
  end

  dfh_gap_queue #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .BYPASS(BYPASS)
  ) u_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (i_push),
      .i_push_data(i_push_data),
      .o_pop_valid(o_pop_valid),
      .i_pop      (i_pop),
      .o_pop_data (o_pop_data),
      .o_count    (o_count)
  );

endmodule
