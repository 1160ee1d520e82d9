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

  localparam int LANE_W = WIDTH / LANES;

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // write, lane by lane
  always_ff @(posedge i_clk) begin
    if (i_wr_en) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (i_wr_lanes[lane]) begin
          mem[i_wr_addr][lane*LANE_W+:LANE_W] <= i_wr_data[lane*LANE_W+:LANE_W];
        end
      end
    end
  end

  // read, one cycle; a read of the row written in the same cycle returns the old row
  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      rd_data_r <= mem[i_rd_addr];
    end
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % LANES == 0)
    else $fatal(1, "dfh_ram_1r1w: WIDTH must divide into LANES");
  end

  property p_wr_addr_range;
    @(posedge i_clk) i_wr_en |-> (32'(i_wr_addr) < DEPTH);
  endproperty
  a_wr_addr_range :
  assert property (p_wr_addr_range);

  property p_rd_addr_range;
    @(posedge i_clk) i_rd_en |-> (32'(i_rd_addr) < DEPTH);
  endproperty
  a_rd_addr_range :
  assert property (p_rd_addr_range);
`endif

endmodule
