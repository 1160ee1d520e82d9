module dfh_ram_1p #(
    parameter  int DEPTH  = 256,
    parameter  int WIDTH  = 64,
    parameter  int LANES  = 1,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_wr,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wr_data,
    input  logic [ LANES-1:0] i_wr_lanes,
    output logic [ WIDTH-1:0] o_rd_data
);

  localparam int LANE_W = WIDTH / LANES;

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rd_data_r;

  // one access per cycle, read or write
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_wr) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (i_wr_lanes[lane]) begin
            mem[i_addr][lane*LANE_W+:LANE_W] <= i_wr_data[lane*LANE_W+:LANE_W];
          end
        end
      end else begin
        rd_data_r <= mem[i_addr];
      end
    end
  end

  assign o_rd_data = rd_data_r;

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH % LANES == 0)
    else $fatal(1, "dfh_ram_1p: WIDTH must divide into LANES");
  end

  property p_addr_range;
    @(posedge i_clk) i_en |-> (32'(i_addr) < DEPTH);
  endproperty
  a_addr_range :
  assert property (p_addr_range);
`endif

endmodule
