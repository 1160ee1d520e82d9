module dfh_rcv_wheel_update
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = 256,
    parameter  int SLOT_BITS = SLOT_W,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int PLACE_W   = 2 + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TICK_W-1:0] i_now_us,
    input logic              i_step,
    input logic [TICK_W-1:0] i_wheel,

    // queue read of the entry that arrives in the next cycle
    input logic                 i_read,
    input logic                 i_read_timer,
    input logic [GAP_REC_W-1:0] i_read_record,

    input logic i_valid,
    // the range and reply fields go to the record rams, not to the wheel
    /* verilator lint_off UNUSEDSIGNAL */
    input upd_entry_t i_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // timers of a split's parent or a changed record, read a stage ahead
    output logic                   o_timer_rd_en,
    output logic       [REC_W-1:0] o_timer_rd_addr,
    input  rec_timer_t             i_timer_rd_data,

    // record row writes of this unit and the walker, and the list operation of this cycle
    input logic                   i_row_wr_en,
    input logic       [REC_W-1:0] i_row_wr_addr,
    input rec_timer_t             i_row_wr_timer,
    input logic                   i_op_valid,
    input logic       [REC_W-1:0] i_op_record,
    input logic                   i_op_insert,

    input logic [RECORDS-1:0] i_rec_valid,
    input logic [RECORDS-1:0] i_rec_want,
    input logic [RECORDS-1:0] i_rec_restart,
    input logic [RECORDS-1:0] i_armed,
    input logic               i_walk_expiring,
    input logic [  REC_W-1:0] i_walk_record,

    // list operation and record write of stage 2
    output logic                   o_s1_insert,
    output logic                   o_list_valid,
    output logic                   o_list_remove,
    output logic                   o_list_insert,
    output logic     [PLACE_W-1:0] o_list_target,
    output logic     [  REC_W-1:0] o_record,
    output logic                   o_open,
    output logic                   o_close,
    output rec_row_t               o_row,

    // a request round for the record of stage 2 outside the walker, from its start or its cursor
    output logic o_kick,
    output logic o_kick_restart,

    output logic o_busy
);

  // stage 1, parent timers forwarded from writes in the read cycle and in this one
  logic fwd_valid_r;
  rec_timer_t fwd_timer_r;
  logic [REC_W-1:0] s1_record;
  logic [REC_W-1:0] s1_parent;
  logic s1_open;
  logic s1_split;
  rec_timer_t parent_timer;
  logic parent_armed;
  logic parent_due;
  logic [TICK_W-1:0] now_next;
  logic [TICK_W-1:0] place_deadline;
  logic [PLACE_W-1:0] s1_target;

  assign o_timer_rd_en   = i_read && i_read_timer;
  assign o_timer_rd_addr = i_read_record[REC_W-1:0];

  always_ff @(posedge i_clk) begin
    fwd_valid_r <= i_row_wr_en && (i_row_wr_addr == i_read_record[REC_W-1:0]);
    fwd_timer_r <= i_row_wr_timer;
  end

  assign s1_record = i_entry.record[REC_W-1:0];
  // a change reads its own timers through the parent path
  assign s1_parent = (i_entry.op == GUPD_CHANGE) ? s1_record : i_entry.parent[REC_W-1:0];
  assign s1_open = i_valid && (i_entry.op == GUPD_OPEN);
  assign s1_split = i_valid && (i_entry.op == GUPD_SPLIT);
  assign o_s1_insert = s1_open || s1_split;

  always_comb begin
    if (i_row_wr_en && (i_row_wr_addr == s1_parent)) begin
      parent_timer = i_row_wr_timer;
    end else if (fwd_valid_r) begin
      parent_timer = fwd_timer_r;
    end else begin
      parent_timer = i_timer_rd_data;
    end
    if (i_op_valid && (i_op_record == s1_parent)) begin
      parent_armed = i_op_insert;
    end else begin
      parent_armed = i_armed[s1_parent];
    end
  end

  // the parent's deadline as it stands against the time of stage 2
  assign now_next = i_now_us + TICK_W'(i_step);
  assign parent_due = (tick_diff(now_next, parent_timer.deadline) >= 0);
  assign place_deadline = s1_open ? i_entry.wait_at : parent_timer.deadline;

  dfh_rcv_wheel_place #(
      .SLOT_BITS(SLOT_BITS)
  ) u_place (
      .i_deadline(place_deadline),
      .i_wheel   (i_wheel),
      .o_place   (s1_target)
  );

  // stage 2 registers
  logic s2_valid_r;
  gap_update_e s2_op_r;
  logic [REC_W-1:0] s2_record_r;
  logic [REC_W-1:0] s2_parent_r;
  logic [TAG_W-1:0] s2_tag_r;
  logic [CHANNEL_W-1:0] s2_channel_r;
  recovery_mode_e s2_mode_r;
  logic [SESSION_W-1:0] s2_session_r;
  rec_timer_t s2_timer_r;
  logic [PLACE_W-1:0] s2_target_r;
  logic s2_parent_armed_r;
  logic s2_parent_due_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s2_op_r <= i_entry.op;
      s2_record_r <= s1_record;
      s2_parent_r <= s1_parent;
      s2_tag_r <= i_entry.tag;
      s2_channel_r <= i_entry.channel;
      s2_mode_r <= i_entry.mode;
      s2_session_r <= i_entry.session;
      s2_target_r <= s1_target;
      s2_parent_armed_r <= parent_armed;
      s2_parent_due_r <= parent_due;
      if (s1_open) begin
        s2_timer_r <= '{
            phase: PHASE_LINE_WAIT,
            attempts: '0,
            bound: i_entry.bound_at,
            deadline: i_entry.wait_at
        };
      end else begin
        s2_timer_r <= parent_timer;
      end
    end
  end

  // stage 2, list operation and record write
  logic s2_open;
  logic s2_split;
  logic s2_close;
  logic s2_change;
  logic parent_in_flight;
  logic resume;
  logic join_round;
  logic parent_round;
  logic resumed_r;
  logic round_seen_r;
  logic [REC_W-1:0] resumed_record_r;

  assign s2_open = s2_valid_r && (s2_op_r == GUPD_OPEN);
  assign s2_split = s2_valid_r && (s2_op_r == GUPD_SPLIT);
  assign s2_close = s2_valid_r && (s2_op_r == GUPD_CLOSE) && i_rec_valid[s2_record_r];

  // the parent's expiry counts as in flight from its deadline until the walker re-arms it
  assign parent_in_flight = !s2_parent_armed_r || s2_parent_due_r ||
      (i_walk_expiring && (i_walk_record == s2_parent_r));

  assign o_list_valid = s2_open || s2_split || (s2_close && i_armed[s2_record_r]);
  assign o_list_remove = s2_close;
  assign o_list_insert = s2_open || s2_split;
  assign o_list_target = (s2_split && parent_in_flight) ? {LIST_DUE, SLOT_BITS'(0)} : s2_target_r;
  assign o_record = s2_record_r;
  assign o_open = s2_open || s2_split;
  assign o_close = s2_close;

  always_comb begin
    o_row = '{
        tag: s2_tag_r,
        channel: s2_channel_r,
        mode: s2_mode_r,
        session: s2_session_r,
        timer: s2_timer_r
    };
    if (s2_split && parent_in_flight) begin
      o_row.timer.deadline = i_now_us;
    end
  end

  // A change of a retransmission gap whose round has finished restarts the round from the
  // cursor, so a raised end is requested. One whose round still runs needs nothing here, because
  // the builder takes the new bounds at its next pass.
  assign s2_change = s2_valid_r && (s2_op_r == GUPD_CHANGE) && i_rec_valid[s2_record_r];
  assign resume = s2_change && (s2_mode_r == RECOVERY_RETRANS) &&
      (s2_timer_r.phase == PHASE_RETRY) && !i_rec_want[s2_record_r];

  // The upper part of a split joins its parent's running round from its own start. The change
  // that comes with a split only lowers the parent's end, so a resume by it does not count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resumed_r <= 1'b0;
    end else if (s2_valid_r) begin
      resumed_r <= resume;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s2_valid_r) resumed_record_r <= s2_record_r;
  end

  // A hold of the queue read can let a pass of the parent's round read the lowered end before the
  // split arrives. A round that ran at the change, or that an expiry started since, therefore
  // counts even when it has ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      round_seen_r <= 1'b0;
    end else if (s2_valid_r) begin
      round_seen_r <= s2_change && i_rec_want[s2_record_r];
    end else if (i_rec_restart[resumed_record_r]) begin
      round_seen_r <= 1'b1;
    end
  end

  assign parent_round = (i_rec_want[s2_parent_r] &&
      !(resumed_r && (resumed_record_r == s2_parent_r))) || i_rec_restart[s2_parent_r] ||
      (round_seen_r && (resumed_record_r == s2_parent_r));
  assign join_round = s2_split && !parent_in_flight && (s2_mode_r == RECOVERY_RETRANS) &&
      parent_round;

  assign o_kick = resume || join_round;
  assign o_kick_restart = join_round;

  assign o_busy = s2_valid_r;

endmodule
