module dfh_rcv_wheel_wrap
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
#(
    parameter int RECORDS   = 4,
    parameter int SLOT_BITS = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_step,

    // the queue offers an entry, read now and applied from the next cycle
    input logic       i_read,
    input upd_entry_t i_next,

    input logic     i_event_ready,
    input logic     i_job_ready,
    input job_ack_t i_job_ack
);

  localparam int REC_W = $clog2(RECORDS);

  localparam logic [2:0] WALK_DECIDE = 3'd2;
  localparam logic [2:0] WALK_PLACE = 3'd3;
  localparam logic [2:0] WALK_OP = 3'd4;

  // one retry with a backoff of 1 us and a snapshot request in every session, so each decision
  // path is taken without the cost of a symbolic backoff
  session_cfg_t [NUM_SESSIONS-1:0] sessions;

  always_comb begin
    sessions = '0;
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      sessions[session].first_backoff_us = 24'd1;
      sessions[session].retry_limit = 8'd1;
      sessions[session].snapshot_request = 1'b1;
    end
  end

  // start in reset, which only an initial value can pin down in a proof
  logic first_r = 1'b1;
  logic [TICK_W-1:0] now_r;
  logic valid_r;
  upd_entry_t entry_r;
  logic [RECORDS-1:0] open_r;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
    if (!i_rst_n) begin
      now_r   <= '0;
      valid_r <= 1'b0;
      open_r  <= '0;
    end else begin
      now_r   <= now_r + TICK_W'(i_step);
      valid_r <= i_read;
      if (i_read) begin
        case (i_next.op)
          GUPD_OPEN:  open_r[REC_W'(i_next.record)] <= 1'b1;
          GUPD_SPLIT: open_r[REC_W'(i_next.record)] <= 1'b1;
          GUPD_CLOSE: open_r[REC_W'(i_next.record)] <= 1'b0;
          default:    ;
        endcase
      end
    end
    if (i_read) entry_r <= i_next;
  end

  // updates as the channel pipeline makes them: an open or split takes a free record, a split's
  // parent and a changed or closed record are open, and the queue takes the deadlines from the
  // time. Delays are kept below twice the span of the top level, which still reaches past it.
  localparam logic [TICK_W-1:0] DELAY_LIMIT = TICK_W'(2 << (3 * SLOT_BITS));

  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (((i_next.wait_at - now_r) <= (i_next.bound_at - now_r)) &&
            ((i_next.bound_at - now_r) < DELAY_LIMIT));
    assume (32'(i_next.record) < RECORDS);
    assume (32'(i_next.parent) < RECORDS);
    if (i_read && ((i_next.op == GUPD_OPEN) || (i_next.op == GUPD_SPLIT))) begin
      assume (!open_r[REC_W'(i_next.record)]);
    end
    if (i_read && (i_next.op == GUPD_SPLIT)) assume (open_r[REC_W'(i_next.parent)]);
    if (i_read && ((i_next.op == GUPD_CLOSE) || (i_next.op == GUPD_CHANGE))) begin
      assume (open_r[REC_W'(i_next.record)]);
    end
  end

  // The time base stays within 2^30 us of the wheel time. Only an event queue that refuses an
  // expiry for that long could break this, and the signed compares of ticks would then wrap.
  always_comb begin
    assume (tick_diff(now_r, u_wheel.wheel) < 32'sh4000_0000);
  end

  // Open records as the updates in flight leave them. The entry read last cycle and the one in
  // stage 2 of the wheel have not yet reached the record flags.
  logic open_wrong;

  function automatic logic open_before(input logic after, input gap_update_e op);
    case (op)
      GUPD_OPEN, GUPD_SPLIT: return 1'b0;
      GUPD_CLOSE: return 1'b1;
      default: return after;
    endcase
  endfunction

  always_comb begin
    open_wrong = 1'b0;
    for (int record = 0; record < RECORDS; record++) begin
      logic open;
      open = open_r[record];
      if (valid_r && (32'(entry_r.record) == record)) begin
        if (((entry_r.op == GUPD_OPEN) || (entry_r.op == GUPD_SPLIT)) && !open) open_wrong = 1'b1;
        if ((entry_r.op == GUPD_CLOSE) && open) open_wrong = 1'b1;
        open = open_before(open, entry_r.op);
      end
      if (u_wheel.u_update.s2_valid_r && (32'(u_wheel.u_update.s2_record_r) == record)) begin
        if (((u_wheel.u_update.s2_op_r == GUPD_OPEN) || (u_wheel.u_update.s2_op_r == GUPD_SPLIT))
            && !open) begin
          open_wrong = 1'b1;
        end
        if ((u_wheel.u_update.s2_op_r == GUPD_CLOSE) && open) open_wrong = 1'b1;
        open = open_before(open, u_wheel.u_update.s2_op_r);
      end
      if (u_wheel.rec_valid_r[record] != open) open_wrong = 1'b1;
    end
    if (valid_r && (32'(entry_r.record) >= RECORDS)) open_wrong = 1'b1;
  end

  // an open in stage 1 has its line-wait deadline from the time of the cycle before
  logic signed [TICK_W-1:0] open_wait;
  logic open_wait_wrong;

  assign open_wait = tick_diff(entry_r.wait_at, now_r);
  assign open_wait_wrong = valid_r && (entry_r.op == GUPD_OPEN) &&
      ((open_wait < -1) || (open_wait >= signed'(DELAY_LIMIT)));

  // Every invariant is stated here once more, unclocked, as one bit of holds. Each proof task
  // asserts one bit or a few and assumes all of them in the cycle before, so the tasks together
  // make one induction with small solver calls. The clocked copies are left to simulation.
  localparam int INVARIANTS = 19;

  logic [INVARIANTS-1:0] holds;
  logic [INVARIANTS-1:0] held_r;
  logic checked_r;

  always_comb begin
    holds[0] = !open_wrong;
    holds[1] = !open_wait_wrong;
    holds[2] = u_wheel.u_wheel_props.waiting_r == u_wheel.armed;
    holds[3] = (u_wheel.armed & ~u_wheel.rec_valid_r) == '0;
    holds[4] = !u_wheel.walk_held || u_wheel.u_walk.walk_dead_r ||
        u_wheel.armed[u_wheel.walk_record];
    holds[5] = (u_wheel.u_walk.walk_r <= WALK_OP) && ((u_wheel.u_walk.walk_r != WALK_OP) ||
        u_wheel.u_walk.walk_act_r || u_wheel.walk_insert) &&
        (((u_wheel.u_walk.walk_r != WALK_DECIDE) && (u_wheel.u_walk.walk_r != WALK_PLACE)) ||
        u_wheel.u_walk.walk_act_r);
    holds[6] = !u_wheel.u_lists.u_lists_props.record_wrong;
    holds[7] = !u_wheel.u_lists.u_lists_props.head_wrong;
    holds[8] = !u_wheel.u_lists.u_lists_props.op_wrong;
    holds[9] = !u_wheel.walk_expire || u_wheel.u_wheel_props.waiting_r[u_wheel.walk_record];
    holds[10] = !u_wheel.walk_expire ||
        (tick_diff(now_r, u_wheel.u_wheel_props.deadline_r[u_wheel.walk_record]) >= 0);
    holds[11] = !u_wheel.u_wheel_props.time_wrong;
    holds[12] = !u_wheel.u_wheel_props.due_wrong;
    holds[13] = !u_wheel.u_wheel_props.level0_wrong;
    holds[14] = !u_wheel.u_wheel_props.level1_wrong;
    holds[15] = !u_wheel.u_wheel_props.level2_wrong;
    holds[16] = !u_wheel.u_wheel_props.rows_wrong;
    holds[17] = !u_wheel.u_wheel_props.walk_wrong;
    holds[18] = !u_wheel.u_wheel_props.update_wrong;
  end

  always_ff @(posedge i_clk) begin
    checked_r <= i_rst_n && !first_r;
    held_r <= holds;
  end

  always_comb begin
    if (checked_r) begin
      past_invariants : assert (&held_r);
    end
    if (i_rst_n && !first_r) begin
      open_check : assert (holds[0]);
      open_wait_check : assert (holds[1]);
      waiting_check : assert (holds[2]);
      armed_open_check : assert (holds[3]);
      walk_armed_check : assert (holds[4]);
      walk_state_check : assert (holds[5]);
      list_links_check : assert (holds[6]);
      list_heads_check : assert (holds[7]);
      list_op_check : assert (holds[8]);
      expire_once_check : assert (holds[9]);
      not_early_check : assert (holds[10]);
      time_check : assert (holds[11]);
      due_check : assert (holds[12]);
      level0_check : assert (holds[13]);
      level1_check : assert (holds[14]);
      level2_check : assert (holds[15]);
      rows_check : assert (holds[16]);
      walk_check : assert (holds[17]);
      update_check : assert (holds[18]);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dfh_rcv_wheel #(
      .RECORDS  (RECORDS),
      .SLOT_BITS(SLOT_BITS)
  ) u_wheel (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sessions   (sessions),
      .i_now_us     (now_r),
      .i_step       (i_step),
      .o_hold_update(),
      .i_read       (i_read),
      .i_read_timer ((i_next.op == GUPD_SPLIT) || (i_next.op == GUPD_CHANGE)),
      .i_read_record((i_next.op == GUPD_SPLIT) ? i_next.parent : i_next.record),
      .i_upd_valid  (valid_r),
      .i_upd        (entry_r),
      .o_event_valid(),
      .i_event_ready(i_event_ready),
      .o_event      (),
      .o_job_valid  (),
      .i_job_ready  (i_job_ready),
      .o_job        (),
      .i_job_ack    (i_job_ack),
      .o_rec_valid  (),
      .o_rec_want   (),
      .o_rec_restart(),
      .o_busy       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
