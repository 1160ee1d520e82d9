module dfh_rcv_wheel_walk
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = 256,
    parameter  int SLOT_BITS = SLOT_W,
    parameter  int LAG_LIMIT = 8,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int LINK_W    = REC_W + 1,
    localparam int PLACE_W   = 2 + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input session_cfg_t [NUM_SESSIONS-1:0] i_sessions,
    input logic         [      TICK_W-1:0] i_now_us,

    // list heads
    input  logic [ LINK_W-1:0] i_due_head,
    output logic [PLACE_W-1:0] o_read_place,
    input  logic [ LINK_W-1:0] i_read_head,
    input  logic               i_any_armed,

    // record rows, read at the pick
    output logic                 o_row_rd_en,
    output logic     [REC_W-1:0] o_row_rd_addr,
    input  rec_row_t             i_row,

    // updates in flight
    input logic             i_s1_insert,
    input logic             i_s2_insert,
    input logic             i_s2_list,
    input logic [REC_W-1:0] i_s2_record,
    input logic             i_s2_update,

    // list operation and record write of a decision
    output logic                   o_commit,
    output logic                   o_expire,
    output logic     [  REC_W-1:0] o_record,
    output logic                   o_insert,
    output logic     [PLACE_W-1:0] o_target,
    output rec_row_t               o_row,
    output logic                   o_held,
    output logic                   o_expiring,

    // expiries and request jobs
    input  logic       i_pending,
    output logic       o_event_valid,
    input  logic       i_event_ready,
    output seq_event_t o_event,
    output logic       o_job_decided,
    output logic       o_job_valid,
    input  logic       i_job_ready,
    input  logic       i_job_room,

    // update reads held for a commit
    output logic o_hold_update,

    output logic [TICK_W-1:0] o_wheel,
    output logic              o_busy
);

  typedef enum logic [1:0] {
    STAGE_IDLE = 2'd0,
    STAGE_L2   = 2'd1,
    STAGE_L1   = 2'd2,
    STAGE_L0   = 2'd3
  } stage_e;

  typedef enum logic [2:0] {
    WALK_FREE   = 3'd0,
    WALK_READ   = 3'd1,
    WALK_DECIDE = 3'd2,
    WALK_PLACE  = 3'd3,
    WALK_OP     = 3'd4
  } walk_e;

  function automatic logic [TICK_W-1:0] backoff(input logic [23:0] first_us,
                                                input logic [ATTEMPT_W-1:0] shift);
    logic [63:0] value;
    value = (shift >= ATTEMPT_W'(40)) ? 64'hFFFF_FFFF_FFFF_FFFF : (64'(first_us) << shift);
    return (value > 64'(MAX_DELAY_US)) ? MAX_DELAY_US : TICK_W'(value);
  endfunction

  walk_e walk_r;
  stage_e stage_r;
  logic [TICK_W-1:0] wheel_r;
  logic [REC_W-1:0] walk_record_r;
  logic walk_act_r;
  logic walk_dead_r;
  rec_row_t walk_row_r;
  logic [23:0] walk_backoff_r;
  logic [7:0] walk_retry_limit_r;
  logic walk_snapshot_request_r;
  logic [PLACE_W-1:0] walk_target_r;

  logic dec_event_r;
  expire_reason_e dec_reason_r;
  logic dec_job_r;
  phase_e dec_phase_r;
  logic [ATTEMPT_W-1:0] dec_attempts_r;
  logic dec_insert_r;
  logic [TICK_W-1:0] dec_deadline_r;

  // heads of the wheel time
  level_e stage_level;
  logic [SLOT_BITS-1:0] stage_slot;
  logic [REC_W-1:0] candidate;
  logic pick;
  logic freeze;

  always_comb begin
    case (stage_r)
      STAGE_L2: begin
        stage_level = LIST_L2;
        stage_slot  = wheel_r[2*SLOT_BITS+:SLOT_BITS];
      end
      STAGE_L1: begin
        stage_level = LIST_L1;
        stage_slot  = wheel_r[SLOT_BITS+:SLOT_BITS];
      end
      default: begin
        stage_level = LIST_L0;
        stage_slot  = wheel_r[0+:SLOT_BITS];
      end
    endcase
  end

  assign o_read_place = {stage_level, stage_slot};
  assign candidate = i_due_head[REC_W] ? i_read_head[REC_W-1:0] : i_due_head[REC_W-1:0];
  assign pick = (walk_r == WALK_FREE) && (!i_due_head[REC_W] ||
      ((stage_r != STAGE_IDLE) && !i_read_head[REC_W]));

  // an insert registered against this wheel time may still land in the slot just found empty
  assign freeze = i_s1_insert || i_s2_insert;

  assign o_row_rd_en = pick;
  assign o_row_rd_addr = candidate;

  // commit
  logic blocked;

  logic room;
  logic drain_r;

  assign blocked = i_s2_update || (dec_event_r && !i_event_ready) || (dec_job_r && !i_job_ready);
  assign o_commit = (walk_r == WALK_OP) && !walk_dead_r && !blocked;
  assign room = !(dec_event_r && !i_event_ready) && !(dec_job_r && !i_job_room);

  // Once the event or job queue has room for the decision, the queue read stays held until the
  // commit, so stage 2 and the jobs of updates drain instead of taking every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= 1'b0;
    end else if ((walk_r != WALK_OP) || walk_dead_r || o_commit) begin
      drain_r <= 1'b0;
    end else if (room) begin
      drain_r <= 1'b1;
    end
  end

  // walk state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r  <= WALK_FREE;
      stage_r <= STAGE_IDLE;
      wheel_r <= '0;
    end else begin
      case (walk_r)
        WALK_FREE: begin
          if (pick) begin
            walk_r <= WALK_READ;
          end else begin
            case (stage_r)
              STAGE_IDLE: begin
                if (!i_any_armed) begin
                  // nothing to walk, so the wheel time follows the clock, also after a stop
                  if (!freeze) wheel_r <= i_now_us;
                end else if (tick_diff(i_now_us, wheel_r) >= 0) begin
                  if (wheel_r[2*SLOT_BITS-1:0] == '0) begin
                    stage_r <= STAGE_L2;
                  end else if (wheel_r[SLOT_BITS-1:0] == '0) begin
                    stage_r <= STAGE_L1;
                  end else begin
                    stage_r <= STAGE_L0;
                  end
                end
              end
              STAGE_L2: stage_r <= STAGE_L1;
              STAGE_L1: stage_r <= STAGE_L0;
              default: begin
                if (!freeze) begin
                  stage_r <= STAGE_IDLE;
                  wheel_r <= wheel_r + 1'b1;
                end
              end
            endcase
          end
        end
        WALK_READ:   walk_r <= walk_act_r ? WALK_DECIDE : WALK_OP;
        WALK_DECIDE: walk_r <= WALK_PLACE;
        WALK_PLACE:  walk_r <= WALK_OP;
        default: begin
          if (walk_dead_r || !blocked) begin
            walk_r <= WALK_FREE;
          end
        end
      endcase
    end
  end

  // the walk dies when an update removes or reopens its record
  always_ff @(posedge i_clk) begin
    if (pick) begin
      walk_dead_r <= i_s2_list && (i_s2_record == candidate);
    end else if (i_s2_list && (i_s2_record == walk_record_r)) begin
      walk_dead_r <= 1'b1;
    end
  end

  // candidate and its row
  always_ff @(posedge i_clk) begin
    if (pick) begin
      walk_record_r <= candidate;
      walk_act_r <= !i_due_head[REC_W] || (stage_r == STAGE_L0);
    end
    if (walk_r == WALK_READ) begin
      walk_row_r <= i_row;
      walk_backoff_r <= i_sessions[i_row.session].first_backoff_us;
      walk_retry_limit_r <= i_sessions[i_row.session].retry_limit;
      walk_snapshot_request_r <= i_sessions[i_row.session].snapshot_request;
    end
  end

  // place of the walked record, a cascade from its row and an expiry from its decision
  logic [ TICK_W-1:0] place_deadline;
  logic [PLACE_W-1:0] place;

  assign place_deadline = (walk_r == WALK_READ) ? i_row.timer.deadline : dec_deadline_r;

  dfh_rcv_wheel_place #(
      .SLOT_BITS(SLOT_BITS)
  ) u_place (
      .i_deadline(place_deadline),
      .i_wheel   (wheel_r),
      .o_place   (place)
  );

  always_ff @(posedge i_clk) begin
    if (((walk_r == WALK_READ) && !walk_act_r) || (walk_r == WALK_PLACE)) begin
      walk_target_r <= place;
    end
  end

  // expiry decision
  phase_e walk_phase;
  logic [ATTEMPT_W-1:0] walk_attempts;
  logic [TICK_W-1:0] walk_bound;

  assign walk_phase = walk_row_r.timer.phase;
  assign walk_attempts = walk_row_r.timer.attempts;
  assign walk_bound = walk_row_r.timer.bound;

  always_ff @(posedge i_clk) begin
    logic [TICK_W-1:0] delay;
    logic [TICK_W-1:0] retry_at;
    if ((walk_r == WALK_READ) && !walk_act_r) begin
      // a cascade only moves the entry to its place one level down
      dec_event_r <= 1'b0;
      dec_job_r <= 1'b0;
      dec_phase_r <= i_row.timer.phase;
      dec_attempts_r <= i_row.timer.attempts;
      dec_insert_r <= 1'b1;
      dec_deadline_r <= i_row.timer.deadline;
    end else if (walk_r == WALK_DECIDE) begin
      delay = backoff(walk_backoff_r, (walk_phase == PHASE_LINE_WAIT) ? '0 : walk_attempts);
      retry_at = (tick_diff(walk_bound, i_now_us) <= signed'(delay)) ? walk_bound :
          i_now_us + delay;
      dec_event_r <= 1'b0;
      dec_reason_r <= EXPIRE_BOUND;
      dec_job_r <= 1'b0;
      dec_phase_r <= walk_phase;
      dec_attempts_r <= walk_attempts;
      dec_insert_r <= 1'b1;
      dec_deadline_r <= walk_bound;
      // compared this way round, a bound exactly half the tick range away counts as reached
      // and is never armed again as a deadline that the place logic reads as past
      if (tick_diff(walk_bound, wheel_r) <= 0) begin
        dec_event_r  <= 1'b1;
        dec_reason_r <= EXPIRE_BOUND;
        dec_phase_r  <= PHASE_DONE;
        dec_insert_r <= 1'b0;
      end else begin
        case (walk_phase)
          PHASE_LINE_WAIT: begin
            case (walk_row_r.mode)
              RECOVERY_RETRANS: begin
                dec_job_r <= 1'b1;
                dec_phase_r <= PHASE_RETRY;
                dec_attempts_r <= ATTEMPT_W'(1);
                dec_deadline_r <= retry_at;
              end
              RECOVERY_SNAPSHOT: begin
                // one decision carries an event or a job, never both, so with a request the
                // gap is marked first and comes back due at once for its request.
                if (walk_attempts == '0) begin
                  dec_event_r  <= 1'b1;
                  dec_reason_r <= EXPIRE_SNAPSHOT_WAIT;
                end
                if ((walk_attempts == '0) && walk_snapshot_request_r) begin
                  dec_attempts_r <= ATTEMPT_W'(1);
                  dec_deadline_r <= i_now_us;
                end else begin
                  dec_job_r   <= walk_snapshot_request_r && (walk_attempts != '0);
                  dec_phase_r <= PHASE_BOUND_WAIT;
                end
              end
              default: begin
                dec_event_r  <= 1'b1;
                dec_reason_r <= EXPIRE_LINE_WAIT;
                dec_phase_r  <= PHASE_BOUND_WAIT;
              end
            endcase
          end
          PHASE_RETRY: begin
            if (walk_attempts > walk_retry_limit_r) begin
              dec_event_r  <= 1'b1;
              dec_reason_r <= EXPIRE_RETRY_LIMIT;
              dec_phase_r  <= PHASE_BOUND_WAIT;
            end else begin
              dec_job_r <= 1'b1;
              dec_attempts_r <= (walk_attempts == '1) ? walk_attempts : walk_attempts + 1'b1;
              dec_deadline_r <= retry_at;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // outputs
  always_comb begin
    o_row = walk_row_r;
    o_row.timer.phase = dec_phase_r;
    o_row.timer.attempts = dec_attempts_r;
    o_row.timer.deadline = dec_deadline_r;
  end

  assign o_expire = o_commit && walk_act_r;
  assign o_record = walk_record_r;
  assign o_insert = dec_insert_r;
  assign o_target = walk_target_r;
  assign o_held = (walk_r != WALK_FREE);
  assign o_expiring = (walk_r != WALK_FREE) && walk_act_r;

  logic [GAP_REC_W-1:0] event_record;

  always_comb begin
    event_record = '0;
    event_record[REC_W-1:0] = walk_record_r;
  end

  assign o_event_valid = o_commit && dec_event_r;
  assign o_event = '{
          kind: EVENT_TIMER,
          channel: walk_row_r.channel,
          gap_record: event_record,
          arg: {22'b0, dec_reason_r, walk_row_r.tag}
      };
  assign o_job_decided = o_commit && dec_job_r;
  assign o_job_valid = o_job_decided && !i_pending;

  // A commit needs a cycle without a stage-2 update, so the queue read that would meet it is
  // skipped: the pick of a cascade and WALK_DECIDE of an expiry come two cycles before WALK_OP.
  assign o_hold_update = (pick && i_due_head[REC_W] && (stage_r != STAGE_L0)) ||
      (walk_r == WALK_DECIDE) || drain_r;

  assign o_wheel = wheel_r;
  assign o_busy = (walk_r != WALK_FREE) || (stage_r != STAGE_IDLE);

`ifndef SYNTHESIS
  // an expiry that waits for the event queue holds the wheel back, so the lag limits hold only
  // from the time the wheel has caught up after such a wait
  logic event_wait_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_wait_r <= 1'b0;
    end else if ((walk_r == WALK_OP) && !walk_dead_r && dec_event_r && !i_event_ready) begin
      event_wait_r <= 1'b1;
    end else if (tick_diff(i_now_us, wheel_r) < 0) begin
      event_wait_r <= 1'b0;
    end
  end

  property p_wheel_lag;
    @(posedge i_clk) disable iff (!i_rst_n || event_wait_r || !i_any_armed) tick_diff(
        i_now_us, wheel_r
    ) <= LAG_LIMIT;
  endproperty
  a_wheel_lag :
  assert property (p_wheel_lag);

  property p_armed_within_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (o_commit && dec_insert_r) |-> (tick_diff(
        walk_bound, dec_deadline_r
    ) >= 0);
  endproperty
  a_armed_within_bound :
  assert property (p_armed_within_bound);

  // registered place still current at the list write
  logic [PLACE_W-1:0] place_now;

  dfh_rcv_wheel_place #(
      .SLOT_BITS(SLOT_BITS)
  ) u_place_check (
      .i_deadline(dec_deadline_r),
      .i_wheel   (wheel_r),
      .o_place   (place_now)
  );

  property p_target_current;
    @(posedge i_clk) disable iff (!i_rst_n) (o_commit && dec_insert_r) |-> (walk_target_r ==
        place_now);
  endproperty
  a_target_current :
  assert property (p_target_current);

  // with room for its decision the walk commits once stage 2 and the jobs of updates have drained
  localparam int DRAIN_LIMIT = KICK_DEPTH + 2;

  logic [$clog2(DRAIN_LIMIT+2)-1:0] drain_count_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !drain_r) begin
      drain_count_r <= '0;
    end else if (room && !o_commit && (32'(drain_count_r) <= DRAIN_LIMIT)) begin
      drain_count_r <= drain_count_r + 1'b1;
    end
  end

  property p_drain_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(drain_count_r) <= DRAIN_LIMIT;
  endproperty
  a_drain_bound :
  assert property (p_drain_bound);

  property p_event_or_job;
    @(posedge i_clk) disable iff (!i_rst_n) !(dec_event_r && dec_job_r && o_commit);
  endproperty
  a_event_or_job :
  assert property (p_event_or_job);
`endif

endmodule
