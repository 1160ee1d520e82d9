module dfh_rcv_wheel_props
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = 4,
    parameter  int SLOT_BITS = SLOT_W,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int PLACE_W   = 2 + SLOT_BITS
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

    // records on the wheel and open, and the record that the walker holds
    input logic [RECORDS-1:0] i_armed,
    input logic [RECORDS-1:0] i_open,
    input logic               i_walk_held,
    input logic               i_walk_dead,
    input logic [  REC_W-1:0] i_walk_record,
    input logic [        2:0] i_walk_state,
    input logic               i_walk_act,
    input logic               i_walk_insert,

    // wheel time and walk stage
    input logic [TICK_W-1:0] i_wheel,
    input logic [       1:0] i_stage,

    // list of each armed record as the list properties track it, the due list as place 0
    input logic [RECORDS-1:0][PLACE_W-1:0] i_list,

    // both row copies, and the deadlines and place that the walker holds
    input logic     [$bits(rec_timer_t)-1:0] i_timer_rows   [RECORDS],
    input logic     [  $bits(rec_row_t)-1:0] i_rows         [RECORDS],
    input rec_row_t                          i_walk_read,
    input logic     [            TICK_W-1:0] i_walk_deadline,
    input logic     [           PLACE_W-1:0] i_walk_target,

    // update stages, with the parent's timers as stage 1 has them before this cycle's write
    input logic                      i_s1_split,
    input logic        [  REC_W-1:0] i_s1_parent,
    input logic                      i_fwd_valid,
    input rec_timer_t                i_fwd_timer,
    input rec_timer_t                i_timer_read,
    input logic                      i_s2_valid,
    input gap_update_e               i_s2_op,
    input logic        [  REC_W-1:0] i_s2_parent,
    input rec_timer_t                i_s2_timer,
    input logic        [PLACE_W-1:0] i_s2_target,
    input logic                      i_s2_parent_armed,
    input logic                      i_s2_parent_due
);

  localparam int SLOTS = 1 << SLOT_BITS;
  localparam int L1_W = TICK_W - SLOT_BITS;
  localparam int L2_W = TICK_W - 2 * SLOT_BITS;

  // beyond any lag of the wheel behind the time base
  localparam logic signed [TICK_W-1:0] FAR_US = 32'sh4000_0000;

  localparam logic [1:0] STAGE_IDLE = 2'd0;
  localparam logic [1:0] STAGE_L2 = 2'd1;
  localparam logic [1:0] STAGE_L1 = 2'd2;
  localparam logic [1:0] STAGE_L0 = 2'd3;

  localparam logic [2:0] WALK_READ = 3'd1;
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

  // The invariants below place every armed deadline against the wheel time, which is what keeps
  // an expiry from coming early. The wheel time trails the time base by at most the walk in
  // progress, and a stage above level 0 starts only at a wheel time that its level divides.
  logic time_wrong;

  always_comb begin
    time_wrong = (tick_diff(i_now_us, i_wheel) < -1) ||
        ((i_stage != STAGE_IDLE) && (tick_diff(i_now_us, i_wheel) < 0)) ||
        ((i_stage == STAGE_L2) && (i_wheel[2*SLOT_BITS-1:0] != '0)) ||
        ((i_stage == STAGE_L1) && (i_wheel[SLOT_BITS-1:0] != '0));
  end

  // A due deadline has passed. A level-0 deadline lies less than a slot span ahead of the wheel
  // time and a level-1 deadline less than a level-1 span, each in the slot of its own deadline.
  // A level-2 entry is walked no later than its deadline's level-2 slot, which also holds for an
  // entry parked from beyond the top level. An entry whose slot comes up at this wheel time
  // waits for a stage of its level.
  logic due_wrong;
  logic level0_wrong;
  logic level1_wrong;
  logic level2_wrong;
  logic rows_wrong;

  always_comb begin
    due_wrong = 1'b0;
    level0_wrong = 1'b0;
    level1_wrong = 1'b0;
    level2_wrong = 1'b0;
    rows_wrong = 1'b0;
    for (int record = 0; record < RECORDS; record++) begin
      logic [TICK_W-1:0] deadline;
      logic [1:0] level;
      logic [SLOT_BITS-1:0] slot;
      logic [L1_W-1:0] level1_distance;
      logic [L2_W-1:0] level2_distance;
      logic [SLOT_BITS-1:0] level2_ahead;
      logic signed [TICK_W-1:0] passed;
      logic signed [TICK_W-1:0] lead;
      rec_timer_t timer_row;
      rec_row_t row;
      deadline = deadline_r[record];
      {level, slot} = i_list[record];
      level1_distance = deadline[TICK_W-1:SLOT_BITS] - i_wheel[TICK_W-1:SLOT_BITS];
      level2_distance = deadline[TICK_W-1:2*SLOT_BITS] - i_wheel[TICK_W-1:2*SLOT_BITS];
      level2_ahead = slot - i_wheel[2*SLOT_BITS+:SLOT_BITS];
      passed = tick_diff(i_now_us, deadline);
      lead = tick_diff(deadline, i_wheel);
      timer_row = i_timer_rows[record];
      row = i_rows[record];
      if (i_armed[record]) begin
        case (level)
          LIST_DUE: begin
            if ((passed < 0) || (lead < -signed'(MAX_DELAY_US)) || (lead >= FAR_US)) begin
              due_wrong = 1'b1;
            end
          end
          LIST_L0: begin
            if (((deadline - i_wheel) >= TICK_W'(SLOTS)) || (deadline[SLOT_BITS-1:0] != slot)) begin
              level0_wrong = 1'b1;
            end
          end
          LIST_L1: begin
            if ((level1_distance >= L1_W'(SLOTS)) || (deadline[SLOT_BITS+:SLOT_BITS] != slot)) begin
              level1_wrong = 1'b1;
            end
            if ((level1_distance == '0) && ((i_wheel[SLOT_BITS-1:0] != '0) ||
                (i_stage == STAGE_L0))) begin
              level1_wrong = 1'b1;
            end
          end
          default: begin
            if ((lead < 0) || (level2_distance < L2_W'(level2_ahead))) begin
              level2_wrong = 1'b1;
            end
            if ((level2_ahead == '0) && ((i_wheel[2*SLOT_BITS-1:0] != '0) ||
                (i_stage == STAGE_L1) || (i_stage == STAGE_L0))) begin
              level2_wrong = 1'b1;
            end
          end
        endcase
        if ((timer_row.deadline != deadline) || (row.timer.deadline != deadline)) rows_wrong = 1'b1;
      end
    end
  end

  // The walker holds an expiry from the due list or from the level-0 slot of its stage, and a
  // cascade from the slot of its stage. A cascade carries the record's deadline to its list
  // write, and an expiry that arms again never goes more than 1 us behind the wheel time.
  logic [PLACE_W-1:0] walk_place;
  logic signed [TICK_W-1:0] walk_lead;
  logic walk_wrong;

  assign walk_lead = tick_diff(i_walk_deadline, i_wheel);

  dfh_rcv_wheel_place #(
      .SLOT_BITS(SLOT_BITS)
  ) u_walk_place (
      .i_deadline(i_walk_deadline),
      .i_wheel   (i_wheel),
      .o_place   (walk_place)
  );

  // places that the stages walk at this wheel time
  logic [PLACE_W-1:0] level0_walked;
  logic [PLACE_W-1:0] level1_walked;
  logic [PLACE_W-1:0] level2_walked;

  assign level0_walked = {LIST_L0, i_wheel[0+:SLOT_BITS]};
  assign level1_walked = {LIST_L1, i_wheel[SLOT_BITS+:SLOT_BITS]};
  assign level2_walked = {LIST_L2, i_wheel[2*SLOT_BITS+:SLOT_BITS]};

  always_comb begin
    logic [PLACE_W-1:0] list;
    list = i_list[i_walk_record];
    walk_wrong = 1'b0;
    if (i_walk_held && !i_walk_dead) begin
      if (i_walk_act && (list[PLACE_W-1-:2] != LIST_DUE) && ((i_stage != STAGE_L0) ||
          (list != level0_walked))) begin
        walk_wrong = 1'b1;
      end
      if (!i_walk_act && ((i_stage != STAGE_L2) || (list != level2_walked)) &&
          ((i_stage != STAGE_L1) || (list != level1_walked))) begin
        walk_wrong = 1'b1;
      end
      if (!i_walk_act && (i_walk_state == WALK_READ) &&
          (i_walk_read.timer.deadline != deadline_r[i_walk_record])) begin
        walk_wrong = 1'b1;
      end
      if (!i_walk_act && (i_walk_state == WALK_OP) &&
          (i_walk_deadline != deadline_r[i_walk_record])) begin
        walk_wrong = 1'b1;
      end
    end
    if (i_walk_act && i_walk_insert && ((i_walk_state == WALK_PLACE) ||
        (i_walk_state == WALK_OP)) && (walk_lead < -1)) begin
      walk_wrong = 1'b1;
    end
    if ((i_walk_state == WALK_OP) && i_walk_insert && (i_walk_target != walk_place)) begin
      walk_wrong = 1'b1;
    end
  end

  // Stage 1 reads the parent's current deadline, and stage 2 holds the place of its deadline. An
  // open's deadline lies within the longest delay of the time, and a split that is not due takes
  // the deadline of its armed parent.
  logic s2_open;
  logic s2_split;
  logic [TICK_W-1:0] s1_parent_deadline;
  logic [TICK_W-1:0] s2_deadline;
  logic signed [TICK_W-1:0] s2_passed;
  logic [PLACE_W-1:0] s2_place;
  logic update_wrong;

  assign s2_open = i_s2_valid && (i_s2_op == GUPD_OPEN);
  assign s2_split = i_s2_valid && (i_s2_op == GUPD_SPLIT);
  assign s1_parent_deadline = i_fwd_valid ? i_fwd_timer.deadline : i_timer_read.deadline;
  assign s2_deadline = i_s2_timer.deadline;
  assign s2_passed = tick_diff(i_now_us, s2_deadline);

  dfh_rcv_wheel_place #(
      .SLOT_BITS(SLOT_BITS)
  ) u_s2_place (
      .i_deadline(s2_deadline),
      .i_wheel   (i_wheel),
      .o_place   (s2_place)
  );

  always_comb begin
    rec_timer_t parent_row;
    parent_row   = i_timer_rows[i_s1_parent];
    update_wrong = 1'b0;
    if (i_s1_split && (s1_parent_deadline != parent_row.deadline)) update_wrong = 1'b1;
    if ((s2_open || s2_split) && (i_s2_target != s2_place)) update_wrong = 1'b1;
    if (s2_open && ((s2_passed >= signed'(MAX_DELAY_US)) ||
        (s2_passed < -signed'(MAX_DELAY_US)))) begin
      update_wrong = 1'b1;
    end
    if (s2_split && i_s2_parent_armed && (!i_armed[i_s2_parent] ||
        (deadline_r[i_s2_parent] != s2_deadline))) begin
      update_wrong = 1'b1;
    end
    if (s2_split && !i_s2_parent_due && (s2_passed >= 0)) begin
      update_wrong = 1'b1;
    end
  end

  a_wheel_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !time_wrong);

  a_wheel_due_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !due_wrong);

  a_wheel_level0_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level0_wrong);

  a_wheel_level1_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level1_wrong);

  a_wheel_level2_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !level2_wrong);

  a_wheel_row_deadline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rows_wrong);

  a_wheel_walk_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !walk_wrong);

  a_wheel_update_place :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !update_wrong);

endmodule
