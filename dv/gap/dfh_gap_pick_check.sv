module dfh_gap_pick_check #(
    parameter  int WIDTH   = 512,
    localparam int INDEX_W = $clog2(WIDTH)
) (
    input logic               i_clk,
    input logic [  WIDTH-1:0] i_request,
    input logic [INDEX_W-1:0] i_start,
    input logic               i_valid,
    input logic [INDEX_W-1:0] i_index
);

  logic [  WIDTH-1:0] upper;
  logic [  WIDTH-1:0] chosen;
  logic [INDEX_W-1:0] expected;

  // lowest request at or above the start, else the lowest of all, by arithmetic
  always_comb begin
    upper    = i_request & ~((WIDTH'(1) << i_start) - WIDTH'(1));
    chosen   = (upper != '0) ? upper : i_request;
    expected = INDEX_W'($countones((chosen & -chosen) - WIDTH'(1)));
  end

  // The testbench drives on the falling edge, so the inputs have settled by the rising one.
  always @(posedge i_clk) begin
    if (i_valid != (i_request != '0)) $fatal(1, "valid %0b for requests %0h", i_valid, i_request);
    if (i_valid && (i_index != expected))
      $fatal(1, "picked %0d from start %0d, expected %0d", i_index, i_start, expected);
  end

endmodule
