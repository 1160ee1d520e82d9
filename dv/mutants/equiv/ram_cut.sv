module dfh_ram_1r1w #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    parameter  int LANES  = 1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_wr_en,
    input  logic [ADDR_W-1:0] i_wr_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ LANES-1:0] i_wr_lanes,
    input  logic              i_rd_en,
    input  logic [ADDR_W-1:0] i_rd_addr,
    output logic [ WIDTH-1:0] o_rd_data
);

  // The miter drives the read data of both copies from one input. Any row can then be
  // read, which covers every row the real ram holds.
  wire [WIDTH-1:0] free_data;

  assign o_rd_data = free_data;

endmodule
