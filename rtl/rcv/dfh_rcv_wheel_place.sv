module dfh_rcv_wheel_place
  import dfh_rcv_pkg::*;
#(
    parameter  int SLOT_BITS = SLOT_W,
    localparam int PLACE_W   = 2 + SLOT_BITS
) (
    input  logic [ TICK_W-1:0] i_deadline,
    input  logic [ TICK_W-1:0] i_wheel,
    output logic [PLACE_W-1:0] o_place
);

  localparam int SLOTS = 1 << SLOT_BITS;
  localparam int L1_W = TICK_W - SLOT_BITS;
  localparam int L2_W = TICK_W - 2 * SLOT_BITS;

  logic [TICK_W-1:0] level0_distance;
  logic [  L1_W-1:0] level1_distance;
  logic [  L2_W-1:0] level2_distance;

  assign level0_distance = i_deadline - i_wheel;
  assign level1_distance = i_deadline[TICK_W-1:SLOT_BITS] - i_wheel[TICK_W-1:SLOT_BITS];
  assign level2_distance = i_deadline[TICK_W-1:2*SLOT_BITS] - i_wheel[TICK_W-1:2*SLOT_BITS];

  always_comb begin
    if (level0_distance[TICK_W-1]) begin
      o_place = {LIST_DUE, SLOT_BITS'(0)};
    end else if (level0_distance < SLOTS) begin
      o_place = {LIST_L0, i_deadline[SLOT_BITS-1:0]};
    end else if (level1_distance < L1_W'(SLOTS)) begin
      o_place = {LIST_L1, i_deadline[2*SLOT_BITS-1:SLOT_BITS]};
    end else if (level2_distance < L2_W'(SLOTS)) begin
      o_place = {LIST_L2, i_deadline[3*SLOT_BITS-1:2*SLOT_BITS]};
    end else begin
      // beyond the top level, parked in the last slot to be placed again on its cascade
      o_place = {LIST_L2, i_wheel[3*SLOT_BITS-1:2*SLOT_BITS] - 1'b1};
    end
  end

endmodule
