module dfh_hdr_field
  import dfh_pkg::*;
#(
    parameter int BYTES = 8
) (
    input logic i_clk,
    input logic i_enable,

    input logic [WINDOW_W-1:0] i_window,
    input logic [OFFSET_W-1:0] i_offset,

    // one cycle later, byte i of the field from window byte offset + i
    output logic [BYTES-1:0][7:0] o_bytes
);

  localparam int COARSE_BYTES = BYTES + 7;

  // coarse shift by whole eight-byte groups
  logic [COARSE_BYTES-1:0][7:0] coarse;
  always_comb begin
    for (int index = 0; index < COARSE_BYTES; index++) begin
      logic [OFFSET_W-1:0] source;
      source = {i_offset[OFFSET_W-1:3], 3'b000} + OFFSET_W'(index);
      coarse[index] = i_window[8*source+:8];
    end
  end

  logic [COARSE_BYTES-1:0][7:0] coarse_r;
  logic [2:0] fine_r;
  always_ff @(posedge i_clk) begin
    if (i_enable) begin
      coarse_r <= coarse;
      fine_r   <= i_offset[2:0];
    end
  end

  // fine shift by bytes
  always_comb begin
    for (int index = 0; index < BYTES; index++) begin
      o_bytes[index] = coarse_r[32'(fine_r)+index];
    end
  end

endmodule
