module dfh_rcv_wheel_props
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = 4,
    parameter  int SLOT_BITS = SLOT_W,
    localparam int REC_W     = $clog2(RECORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TICK_W-1:0] i_now_us,

    // a deadline armed by an open or split, or by an expiry that waits again
    input logic              i_arm,
    input logic [ REC_W-1:0] i_arm_record,
    input logic [TICK_W-1:0] i_arm_deadline,

    input logic             i_expire,
    input logic             i_expire_again,
    input logic [REC_W-1:0] i_expire_record,

    input logic             i_close,
    input logic [REC_W-1:0] i_close_record,

    // list inserts, with the level of the list
    input logic             i_place,
    input logic [REC_W-1:0] i_place_record,
    input logic [      1:0] i_place_level,

    // records on the wheel and open, and the record that the walker holds
    input logic [RECORDS-1:0] i_armed,
    input logic [RECORDS-1:0] i_open,
    input logic               i_walk_held,
    input logic               i_walk_dead,
    input logic [  REC_W-1:0] i_walk_record,
    input logic [        2:0] i_walk_state,
    input logic               i_walk_act,
    input logic               i_walk_insert
);

  localparam logic [2:0] WALK_DECIDE = 3'd2;
  localparam logic [2:0] WALK_PLACE = 3'd3;
  localparam logic [2:0] WALK_OP = 3'd4;

  // the deadline each record waits for, as armed
  logic [RECORDS-1:0] waiting_r;
  logic [RECORDS-1:0][TICK_W-1:0] deadline_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      if (i_expire && !i_expire_again) waiting_r[i_expire_record] <= 1'b0;
      if (i_close) waiting_r[i_close_record] <= 1'b0;
      if (i_arm) waiting_r[i_arm_record] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arm) deadline_r[i_arm_record] <= i_arm_deadline;
  end

  // A record waits for a deadline exactly while it is on the wheel, and only open records are on
  // it. The walker holds an armed record until an update removes or reopens it.
  a_wheel_waiting_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (waiting_r == i_armed) && ((i_armed & ~i_open) == '0));

  a_wheel_walk_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_walk_held || i_walk_dead || i_armed[i_walk_record]);

  // a cascade puts its record back on the wheel
  a_wheel_cascade_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_walk_state <= WALK_OP) && ((i_walk_state != WALK_OP) || i_walk_act || i_walk_insert) &&
      (((i_walk_state != WALK_DECIDE) && (i_walk_state != WALK_PLACE)) || i_walk_act));

  // one expiry per armed deadline
  a_wheel_expire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_expire || waiting_r[i_expire_record]);

  // never before the deadline
  a_wheel_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_expire || (tick_diff(
      i_now_us, deadline_r[i_expire_record]
  ) >= 0));

`ifdef FORMAL
  // levels that each deadline has passed through, and deadlines armed beyond the top level
  logic [RECORDS-1:0][3:0] levels_r;
  logic [RECORDS-1:0] beyond_r;

  always_ff @(posedge i_clk) begin
    if (i_arm) begin
      levels_r[i_arm_record] <= 4'b1 << i_place_level;
      beyond_r[i_arm_record] <= tick_diff(i_arm_deadline, i_now_us) >= (1 << (3 * SLOT_BITS));
    end else if (i_place) begin
      levels_r[i_place_record][i_place_level] <= 1'b1;
    end
  end

  always_comb begin
    if (i_rst_n && i_expire) begin
      cover (levels_r[i_expire_record] == 4'b0001);
      cover (levels_r[i_expire_record] == 4'b0010);
      cover (levels_r[i_expire_record][LIST_L1]);
      cover (levels_r[i_expire_record][LIST_L2]);
      cover (beyond_r[i_expire_record]);
      cover (i_expire_again);
    end
  end
`endif

endmodule
