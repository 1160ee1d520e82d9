module dfh_rcv_wheel
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
#(
    parameter int CYCLES_PER_US = 384,
    parameter int LAG_LIMIT = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input session_cfg_t [NUM_SESSIONS-1:0] i_sessions,

    // gap updates in pipeline order
    input  logic       i_upd_valid,
    output logic       o_upd_ready,
    input  upd_entry_t i_upd,

    // expiries toward the event queue
    output logic       o_event_valid,
    input  logic       i_event_ready,
    output seq_event_t o_event,

    // request jobs, one queue entry per record at most
    output logic                     o_job_valid,
    input  logic                     i_job_ready,
    output logic     [GAP_REC_W-1:0] o_job,
    input  job_ack_t                 i_job_ack,

    output logic           [NUM_GAP_RECORDS-1:0] o_rec_valid,
    output logic           [NUM_GAP_RECORDS-1:0] o_rec_want,
    output logic           [NUM_GAP_RECORDS-1:0] o_rec_restart,
    output recovery_mode_e [NUM_GAP_RECORDS-1:0] o_rec_mode,

    output logic               o_tick,
    output logic [GAP_REC_W:0] o_open_gaps
);

  localparam int PRESCALE_W = $clog2(CYCLES_PER_US);
  localparam int RECORDS = NUM_GAP_RECORDS;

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

  // time
  logic [PRESCALE_W-1:0] prescale_r;
  logic tick_r;
  logic [TICK_W-1:0] now_r;
  logic [TICK_W-1:0] wheel_r;

  // record state
  logic [RECORDS-1:0] rec_valid_r;
  logic [RECORDS-1:0][TAG_W-1:0] rec_tag_r;
  logic [RECORDS-1:0][CHANNEL_W-1:0] rec_channel_r;
  recovery_mode_e [RECORDS-1:0] rec_mode_r;
  logic [RECORDS-1:0][SESSION_W-1:0] rec_session_r;
  phase_e [RECORDS-1:0] rec_phase_r;
  logic [RECORDS-1:0][ATTEMPT_W-1:0] rec_attempts_r;
  logic [RECORDS-1:0][TICK_W-1:0] rec_bound_r;
  logic [RECORDS-1:0][TICK_W-1:0] rec_deadline_r;
  place_t [RECORDS-1:0] rec_place_r;
  logic [RECORDS-1:0] rec_want_r;
  logic [RECORDS-1:0] rec_restart_r;
  logic [RECORDS-1:0] rec_pending_r;

  // slot lists
  link_t [RECORDS-1:0] next_r;
  link_t [RECORDS-1:0] prev_r;
  link_t [NUM_SLOTS-1:0] head0_r;
  link_t [NUM_SLOTS-1:0] head1_r;
  link_t [NUM_SLOTS-1:0] head2_r;
  link_t due_head_r;
  logic [GAP_REC_W:0] open_count_r;

  function automatic link_t head_of(input place_t place, input link_t [NUM_SLOTS-1:0] head0,
                                    input link_t [NUM_SLOTS-1:0] head1,
                                    input link_t [NUM_SLOTS-1:0] head2, input link_t due_head);
    case (place.level)
      LIST_DUE: return due_head;
      LIST_L0:  return head0[place.slot];
      LIST_L1:  return head1[place.slot];
      LIST_L2:  return head2[place.slot];
      default:  return LINK_NONE;
    endcase
  endfunction

  function automatic place_t place_of(input logic [TICK_W-1:0] deadline,
                                      input logic [TICK_W-1:0] wheel, input logic due);
    logic [TICK_W-1:0] level0_distance;
    logic [TICK_W-SLOT_W-1:0] level1_distance;
    logic [TICK_W-2*SLOT_W-1:0] level2_distance;
    level0_distance = deadline - wheel;
    level1_distance = deadline[TICK_W-1:SLOT_W] - wheel[TICK_W-1:SLOT_W];
    level2_distance = deadline[TICK_W-1:2*SLOT_W] - wheel[TICK_W-1:2*SLOT_W];
    if (due || level0_distance[TICK_W-1]) begin
      return '{level: LIST_DUE, slot: '0};
    end else if (level0_distance < NUM_SLOTS) begin
      return '{level: LIST_L0, slot: deadline[SLOT_W-1:0]};
    end else if (level1_distance < (TICK_W - SLOT_W)'(NUM_SLOTS)) begin
      return '{level: LIST_L1, slot: deadline[2*SLOT_W-1:SLOT_W]};
    end else if (level2_distance < (TICK_W - 2 * SLOT_W)'(NUM_SLOTS)) begin
      return '{level: LIST_L2, slot: deadline[3*SLOT_W-1:2*SLOT_W]};
    end
    // beyond the top level, parked in the last slot to be placed again on its cascade
    return '{level: LIST_L2, slot: wheel[3*SLOT_W-1:2*SLOT_W] - 1'b1};
  endfunction

  function automatic logic [TICK_W-1:0] backoff(input logic [23:0] first_us,
                                                input logic [ATTEMPT_W-1:0] shift);
    logic [63:0] value;
    value = (shift >= ATTEMPT_W'(40)) ? 64'hFFFF_FFFF_FFFF_FFFF : (64'(first_us) << shift);
    return (value > 64'(MAX_DELAY_US)) ? MAX_DELAY_US : TICK_W'(value);
  endfunction

  // tick
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
      tick_r <= 1'b0;
      now_r <= '0;
    end else begin
      tick_r <= 1'b0;
      if (32'(prescale_r) == CYCLES_PER_US - 1) begin
        prescale_r <= '0;
        tick_r <= 1'b1;
        now_r <= now_r + 1'b1;
      end else begin
        prescale_r <= prescale_r + 1'b1;
      end
    end
  end

  // update stage 1, deadlines of a new gap
  logic s2_valid_r;
  // the range and reply fields go to the record rams, not to the wheel
  /* verilator lint_off UNUSEDSIGNAL */
  upd_entry_t s2_upd_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TICK_W-1:0] s2_deadline_r;
  logic [TICK_W-1:0] s2_bound_r;
  logic [TICK_W-1:0] s2_parent_deadline_r;
  logic [TICK_W-1:0] s2_new_deadline;
  logic [TICK_W-1:0] dec_deadline_r;
  logic [GAP_REC_W-1:0] walk_record_r;
  logic walk_commit;

  assign o_upd_ready = 1'b1;

  always_ff @(posedge i_clk) begin
    logic [TICK_W-1:0] bound_delay;
    logic [TICK_W-1:0] wait_delay;
    bound_delay = (TICK_W'(i_upd.gap_bound_us) > MAX_DELAY_US) ? MAX_DELAY_US :
        TICK_W'(i_upd.gap_bound_us);
    wait_delay = (TICK_W'(i_upd.line_wait_us) < bound_delay) ? TICK_W'(i_upd.line_wait_us) :
        bound_delay;
    if (i_upd_valid) begin
      s2_upd_r <= i_upd;
      s2_bound_r <= now_r + bound_delay;
      s2_deadline_r <= now_r + wait_delay;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= i_upd_valid;
    end
  end

  // walker registers
  walk_e walk_r;
  stage_e stage_r;
  logic walk_act_r;
  logic [TAG_W-1:0] walk_tag_r;
  place_t walk_place_r;
  phase_e walk_phase_r;
  logic [ATTEMPT_W-1:0] walk_attempts_r;
  logic [TICK_W-1:0] walk_bound_r;
  recovery_mode_e walk_mode_r;
  logic [CHANNEL_W-1:0] walk_channel_r;
  logic [23:0] walk_backoff_r;
  logic [7:0] walk_retry_limit_r;
  logic walk_snapshot_request_r;

  logic dec_event_r;
  expire_reason_e dec_reason_r;
  logic dec_job_r;
  phase_e dec_phase_r;
  logic [ATTEMPT_W-1:0] dec_attempts_r;
  logic dec_insert_r;
  place_t walk_target_r;
  logic walk_live_r;
  logic walk_fresh_r;

  // update stage 2
  logic [GAP_REC_W-1:0] s2_record;
  logic [GAP_REC_W-1:0] s2_parent;
  logic s2_open;
  logic s2_split;
  logic s2_close;
  logic s2_list;
  logic parent_in_flight;

  assign s2_record = s2_upd_r.record;
  assign s2_parent = s2_upd_r.parent;
  assign s2_open = s2_valid_r && (s2_upd_r.op == GUPD_OPEN);
  assign s2_split = s2_valid_r && (s2_upd_r.op == GUPD_SPLIT);
  assign s2_close = s2_valid_r && (s2_upd_r.op == GUPD_CLOSE) && rec_valid_r[s2_record];
  assign s2_list = s2_open || s2_split || (s2_close && (rec_place_r[s2_record].level != LIST_NONE));

  // the parent's expiry counts as in flight from its deadline until the walker re-arms it
  assign parent_in_flight = (rec_phase_r[s2_parent] == PHASE_DONE) ||
      ((walk_r != WALK_FREE) && (walk_record_r == s2_parent)) ||
      (tick_diff(
      now_r, s2_parent_deadline_r
  ) >= 0);

  assign s2_new_deadline = s2_open ? s2_deadline_r :
      (parent_in_flight ? now_r : s2_parent_deadline_r);

  // The parent's deadline is read a stage early to keep the lookup off the list writes, so a
  // deadline written in the same cycle is forwarded.
  always_ff @(posedge i_clk) begin
    if (i_upd_valid) begin
      if ((s2_open || s2_split) && (s2_record == i_upd.parent)) begin
        s2_parent_deadline_r <= s2_new_deadline;
      end else if (walk_commit && (walk_record_r == i_upd.parent)) begin
        s2_parent_deadline_r <= dec_deadline_r;
      end else begin
        s2_parent_deadline_r <= rec_deadline_r[i_upd.parent];
      end
    end
  end

  // list operation, the update stage first
  logic op_valid;
  logic [GAP_REC_W-1:0] op_record;
  logic op_remove;
  logic op_insert;
  logic op_due;
  logic [TICK_W-1:0] op_deadline;
  place_t op_from;

  always_comb begin
    op_valid = 1'b0;
    op_record = s2_record;
    op_remove = 1'b0;
    op_insert = 1'b0;
    op_due = 1'b0;
    op_deadline = s2_deadline_r;
    op_from = rec_place_r[s2_record];
    if (s2_list) begin
      op_valid = 1'b1;
      if (s2_close) begin
        op_remove = 1'b1;
      end else begin
        op_insert = 1'b1;
        if (s2_split) begin
          op_deadline = s2_parent_deadline_r;
          op_due = parent_in_flight;
        end
      end
    end else if (walk_commit) begin
      op_valid  = 1'b1;
      op_record = walk_record_r;
      op_remove = 1'b1;
      op_insert = dec_insert_r;
      op_from   = walk_place_r;
    end
  end

  // placement relative to the wheel time
  // A walked record's place is registered ahead of its list write. This is safe because wheel_r
  // moves only in WALK_FREE.
  place_t target;
  assign target = s2_list ? place_of(op_deadline, wheel_r, op_due) : walk_target_r;

  // link writes of a remove followed by an insert
  link_t op_prev;
  link_t op_next;
  link_t insert_head;
  always_comb begin
    op_prev = prev_r[op_record];
    op_next = next_r[op_record];
    insert_head = head_of(target, head0_r, head1_r, head2_r, due_head_r);
    if (op_remove && (target == op_from) && (insert_head == {1'b0, op_record})) begin
      insert_head = op_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op_valid) begin
      if (op_remove) begin
        if (!op_prev[GAP_REC_W]) begin
          next_r[op_prev[GAP_REC_W-1:0]] <= op_next;
        end
        if (!op_next[GAP_REC_W]) begin
          prev_r[op_next[GAP_REC_W-1:0]] <= op_prev;
        end
      end
      if (op_insert) begin
        next_r[op_record] <= insert_head;
        prev_r[op_record] <= LINK_NONE;
        if (!insert_head[GAP_REC_W]) begin
          prev_r[insert_head[GAP_REC_W-1:0]] <= {1'b0, op_record};
        end
      end else begin
        next_r[op_record] <= LINK_NONE;
        prev_r[op_record] <= LINK_NONE;
      end
    end
  end

  // list heads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head0_r <= {NUM_SLOTS{LINK_NONE}};
      head1_r <= {NUM_SLOTS{LINK_NONE}};
      head2_r <= {NUM_SLOTS{LINK_NONE}};
      due_head_r <= LINK_NONE;
    end else if (op_valid) begin
      if (op_remove && op_prev[GAP_REC_W]) begin
        case (op_from.level)
          LIST_DUE: due_head_r <= op_next;
          LIST_L0:  head0_r[op_from.slot] <= op_next;
          LIST_L1:  head1_r[op_from.slot] <= op_next;
          LIST_L2:  head2_r[op_from.slot] <= op_next;
          default:  ;
        endcase
      end
      if (op_insert) begin
        case (target.level)
          LIST_DUE: due_head_r <= {1'b0, op_record};
          LIST_L0:  head0_r[target.slot] <= {1'b0, op_record};
          LIST_L1:  head1_r[target.slot] <= {1'b0, op_record};
          LIST_L2:  head2_r[target.slot] <= {1'b0, op_record};
          default:  ;
        endcase
      end
    end
  end

  // walker, one record at a time: the due list first, then the slots of the wheel time
  link_t stage_head;
  logic  walk_live;
  logic  walk_ready;
  logic  walk_job_push;
  logic  walk_blocked;
  logic  pending_now;

  always_comb begin
    case (stage_r)
      STAGE_L2: stage_head = head2_r[wheel_r[3*SLOT_W-1:2*SLOT_W]];
      STAGE_L1: stage_head = head1_r[wheel_r[2*SLOT_W-1:SLOT_W]];
      STAGE_L0: stage_head = head0_r[wheel_r[SLOT_W-1:0]];
      default:  stage_head = LINK_NONE;
    endcase
  end

  assign walk_live = rec_valid_r[walk_record_r] && (rec_tag_r[walk_record_r] == walk_tag_r) &&
      (rec_place_r[walk_record_r] == walk_place_r);
  assign pending_now = rec_pending_r[walk_record_r] &&
      !(i_job_ack.valid && i_job_ack.clear_pending && (i_job_ack.record == walk_record_r));
  assign walk_job_push = dec_job_r && !pending_now;

  // The record lookups are registered every cycle and trusted only when no list operation came
  // between. A job decision waits for i_job_ready even when its record has a queue entry, so the
  // builder's acknowledgement never reaches the list writes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_live_r  <= 1'b0;
      walk_fresh_r <= 1'b0;
    end else begin
      walk_live_r  <= walk_live;
      walk_fresh_r <= !s2_list;
    end
  end

  assign walk_ready   = (walk_r == WALK_OP) && walk_fresh_r;
  assign walk_blocked = s2_list || (dec_event_r && !i_event_ready) || (dec_job_r && !i_job_ready);
  assign walk_commit  = walk_ready && walk_live_r && !walk_blocked;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_r  <= WALK_FREE;
      stage_r <= STAGE_IDLE;
      wheel_r <= '0;
    end else begin
      case (walk_r)
        WALK_FREE: begin
          if (!due_head_r[GAP_REC_W]) begin
            walk_r <= WALK_READ;
          end else begin
            case (stage_r)
              STAGE_IDLE: begin
                if (tick_diff(now_r, wheel_r) >= 0) begin
                  if (wheel_r[2*SLOT_W-1:0] == '0) begin
                    stage_r <= STAGE_L2;
                  end else if (wheel_r[SLOT_W-1:0] == '0) begin
                    stage_r <= STAGE_L1;
                  end else begin
                    stage_r <= STAGE_L0;
                  end
                end
              end
              STAGE_L2: begin
                if (!stage_head[GAP_REC_W]) begin
                  walk_r <= WALK_READ;
                end else begin
                  stage_r <= STAGE_L1;
                end
              end
              STAGE_L1: begin
                if (!stage_head[GAP_REC_W]) begin
                  walk_r <= WALK_READ;
                end else begin
                  stage_r <= STAGE_L0;
                end
              end
              default: begin
                if (!stage_head[GAP_REC_W]) begin
                  walk_r <= WALK_READ;
                end else if (!(s2_list && !s2_close)) begin
                  // an insert in this cycle may land in the slot just found empty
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
          if (walk_ready && (!walk_live_r || !walk_blocked)) begin
            walk_r <= WALK_FREE;
          end
        end
      endcase
    end
  end

  // candidate and its state
  always_ff @(posedge i_clk) begin
    if (walk_r == WALK_FREE) begin
      if (!due_head_r[GAP_REC_W]) begin
        walk_record_r <= due_head_r[GAP_REC_W-1:0];
        walk_tag_r <= rec_tag_r[due_head_r[GAP_REC_W-1:0]];
        walk_place_r <= '{level: LIST_DUE, slot: '0};
        walk_act_r <= 1'b1;
      end else begin
        walk_record_r <= stage_head[GAP_REC_W-1:0];
        walk_tag_r <= rec_tag_r[stage_head[GAP_REC_W-1:0]];
        walk_act_r <= (stage_r == STAGE_L0);
        case (stage_r)
          STAGE_L2: walk_place_r <= '{level: LIST_L2, slot: wheel_r[3*SLOT_W-1:2*SLOT_W]};
          STAGE_L1: walk_place_r <= '{level: LIST_L1, slot: wheel_r[2*SLOT_W-1:SLOT_W]};
          default:  walk_place_r <= '{level: LIST_L0, slot: wheel_r[SLOT_W-1:0]};
        endcase
      end
    end
    if (walk_r == WALK_READ) begin
      walk_phase_r <= rec_phase_r[walk_record_r];
      walk_attempts_r <= rec_attempts_r[walk_record_r];
      walk_bound_r <= rec_bound_r[walk_record_r];
      walk_mode_r <= rec_mode_r[walk_record_r];
      walk_channel_r <= rec_channel_r[walk_record_r];
      walk_backoff_r <= i_sessions[rec_session_r[walk_record_r]].first_backoff_us;
      walk_retry_limit_r <= i_sessions[rec_session_r[walk_record_r]].retry_limit;
      walk_snapshot_request_r <= i_sessions[rec_session_r[walk_record_r]].snapshot_request;
    end
  end

  // place of the walked record
  always_ff @(posedge i_clk) begin
    if ((walk_r == WALK_READ) && !walk_act_r) begin
      walk_target_r <= place_of(rec_deadline_r[walk_record_r], wheel_r, 1'b0);
    end else if (walk_r == WALK_PLACE) begin
      walk_target_r <= place_of(dec_deadline_r, wheel_r, 1'b0);
    end
  end

  // expiry decision
  always_ff @(posedge i_clk) begin
    logic [TICK_W-1:0] delay;
    logic [TICK_W-1:0] retry_at;
    if ((walk_r == WALK_READ) && !walk_act_r) begin
      // a cascade only moves the entry to its place one level down
      dec_event_r <= 1'b0;
      dec_job_r <= 1'b0;
      dec_phase_r <= rec_phase_r[walk_record_r];
      dec_attempts_r <= rec_attempts_r[walk_record_r];
      dec_insert_r <= 1'b1;
      dec_deadline_r <= rec_deadline_r[walk_record_r];
    end else if (walk_r == WALK_DECIDE) begin
      delay = backoff(walk_backoff_r, (walk_phase_r == PHASE_LINE_WAIT) ? '0 : walk_attempts_r);
      retry_at = (tick_diff(walk_bound_r, now_r) <= signed'(delay)) ? walk_bound_r : now_r + delay;
      dec_event_r <= 1'b0;
      dec_reason_r <= EXPIRE_BOUND;
      dec_job_r <= 1'b0;
      dec_phase_r <= walk_phase_r;
      dec_attempts_r <= walk_attempts_r;
      dec_insert_r <= 1'b1;
      dec_deadline_r <= walk_bound_r;
      if (tick_diff(wheel_r, walk_bound_r) >= 0) begin
        dec_event_r  <= 1'b1;
        dec_reason_r <= EXPIRE_BOUND;
        dec_phase_r  <= PHASE_DONE;
        dec_insert_r <= 1'b0;
      end else begin
        case (walk_phase_r)
          PHASE_LINE_WAIT: begin
            case (walk_mode_r)
              RECOVERY_RETRANS: begin
                dec_job_r <= 1'b1;
                dec_phase_r <= PHASE_RETRY;
                dec_attempts_r <= ATTEMPT_W'(1);
                dec_deadline_r <= retry_at;
              end
              RECOVERY_SNAPSHOT: begin
                // one decision carries an event or a job, never both, so with a request the
                // gap is marked first and comes back due at once for its request.
                if (walk_attempts_r == '0) begin
                  dec_event_r  <= 1'b1;
                  dec_reason_r <= EXPIRE_SNAPSHOT_WAIT;
                end
                if ((walk_attempts_r == '0) && walk_snapshot_request_r) begin
                  dec_attempts_r <= ATTEMPT_W'(1);
                  dec_deadline_r <= now_r;
                end else begin
                  dec_job_r   <= walk_snapshot_request_r && (walk_attempts_r != '0);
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
            if (walk_attempts_r > walk_retry_limit_r) begin
              dec_event_r  <= 1'b1;
              dec_reason_r <= EXPIRE_RETRY_LIMIT;
              dec_phase_r  <= PHASE_BOUND_WAIT;
            end else begin
              dec_job_r <= 1'b1;
              dec_attempts_r <= (walk_attempts_r == '1) ? walk_attempts_r : walk_attempts_r + 1'b1;
              dec_deadline_r <= retry_at;
            end
          end
          default: ;
        endcase
      end
    end
  end

  assign o_event_valid = walk_commit && dec_event_r;
  assign o_event = '{
          kind: EVENT_TIMER,
          channel: walk_channel_r,
          gap_record: walk_record_r,
          arg: {22'b0, dec_reason_r, walk_tag_r}
      };
  assign o_job_valid = walk_commit && walk_job_push;
  assign o_job = walk_record_r;

  // record state
  always_ff @(posedge i_clk) begin
    if (s2_open || s2_split) begin
      rec_tag_r[s2_record] <= s2_upd_r.tag;
      rec_channel_r[s2_record] <= s2_upd_r.channel;
      rec_mode_r[s2_record] <= s2_upd_r.mode;
      rec_session_r[s2_record] <= s2_upd_r.session;
      if (s2_open) begin
        rec_phase_r[s2_record] <= PHASE_LINE_WAIT;
        rec_attempts_r[s2_record] <= '0;
        rec_bound_r[s2_record] <= s2_bound_r;
        rec_deadline_r[s2_record] <= s2_new_deadline;
      end else begin
        rec_phase_r[s2_record] <= rec_phase_r[s2_parent];
        rec_attempts_r[s2_record] <= rec_attempts_r[s2_parent];
        rec_bound_r[s2_record] <= rec_bound_r[s2_parent];
        rec_deadline_r[s2_record] <= s2_new_deadline;
      end
    end else if (walk_commit) begin
      rec_phase_r[walk_record_r] <= dec_phase_r;
      rec_attempts_r[walk_record_r] <= dec_attempts_r;
      rec_deadline_r[walk_record_r] <= dec_deadline_r;
    end
  end

  // validity, placement and job flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      rec_want_r <= '0;
      rec_restart_r <= '0;
      rec_pending_r <= '0;
      rec_place_r <= '0;
      open_count_r <= '0;
    end else begin
      if (op_valid) begin
        rec_place_r[op_record] <= op_insert ? target : '{level: LIST_NONE, slot: '0};
      end
      if (i_job_ack.valid) begin
        if (i_job_ack.clear_pending) rec_pending_r[i_job_ack.record] <= 1'b0;
        if (i_job_ack.clear_want) rec_want_r[i_job_ack.record] <= 1'b0;
        if (i_job_ack.clear_restart) rec_restart_r[i_job_ack.record] <= 1'b0;
      end
      if (walk_commit && dec_job_r) begin
        rec_want_r[walk_record_r] <= 1'b1;
        rec_restart_r[walk_record_r] <= 1'b1;
        if (walk_job_push) rec_pending_r[walk_record_r] <= 1'b1;
      end
      if (s2_open || s2_split) begin
        rec_valid_r[s2_record] <= 1'b1;
        rec_want_r[s2_record] <= 1'b0;
        rec_restart_r[s2_record] <= 1'b0;
        open_count_r <= open_count_r + 1'b1;
      end else if (s2_close) begin
        rec_valid_r[s2_record] <= 1'b0;
        rec_want_r[s2_record] <= 1'b0;
        open_count_r <= open_count_r - 1'b1;
      end
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec_want = rec_want_r;
  assign o_rec_restart = rec_restart_r;
  assign o_rec_mode = rec_mode_r;
  assign o_tick = tick_r;
  assign o_open_gaps = open_count_r;

`ifndef SYNTHESIS
  property p_open_free;
    @(posedge i_clk) disable iff (!i_rst_n) (s2_open || s2_split) |-> !rec_valid_r[s2_record];
  endproperty
  a_open_free :
  assert property (p_open_free);

  property p_split_parent;
    @(posedge i_clk) disable iff (!i_rst_n) s2_split |-> rec_valid_r[s2_parent];
  endproperty
  a_split_parent :
  assert property (p_split_parent);

  property p_close_open_record;
    @(posedge i_clk) disable iff (!i_rst_n)
        (s2_valid_r && (s2_upd_r.op == GUPD_CLOSE)) |-> rec_valid_r[s2_record];
  endproperty
  a_close_open_record :
  assert property (p_close_open_record);

  // an expiry that waits for the event queue holds the wheel back, so the lag limits hold only
  // from the time the wheel has caught up after such a wait
  logic event_wait_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_wait_r <= 1'b0;
    end else if (walk_ready && walk_live_r && dec_event_r && !i_event_ready) begin
      event_wait_r <= 1'b1;
    end else if (tick_diff(now_r, wheel_r) < 0) begin
      event_wait_r <= 1'b0;
    end
  end

  property p_wheel_lag;
    @(posedge i_clk) disable iff (!i_rst_n || event_wait_r) tick_diff(
        now_r, wheel_r
    ) <= LAG_LIMIT;
  endproperty
  a_wheel_lag :
  assert property (p_wheel_lag);

  property p_armed_within_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (walk_commit && dec_insert_r) |-> (tick_diff(
        walk_bound_r, dec_deadline_r
    ) >= 0);
  endproperty
  a_armed_within_bound :
  assert property (p_armed_within_bound);

  // registered walk state still current at the list write
  property p_walk_target_current;
    @(posedge i_clk) disable iff (!i_rst_n)
        (walk_commit && dec_insert_r) |-> (walk_target_r == place_of(
        dec_deadline_r, wheel_r, 1'b0
    ));
  endproperty
  a_walk_target_current :
  assert property (p_walk_target_current);

  property p_walk_live_current;
    @(posedge i_clk) disable iff (!i_rst_n) walk_commit |-> walk_live;
  endproperty
  a_walk_live_current :
  assert property (p_walk_live_current);

  property p_parent_deadline_current;
    @(posedge i_clk) disable iff (!i_rst_n)
        s2_split |-> (s2_parent_deadline_r == rec_deadline_r[s2_parent]);
  endproperty
  a_parent_deadline_current :
  assert property (p_parent_deadline_current);

  property p_job_only_with_event_free;
    @(posedge i_clk) disable iff (!i_rst_n) !(dec_event_r && dec_job_r && walk_commit);
  endproperty
  a_job_only_with_event_free :
  assert property (p_job_only_with_event_free);

  // every open gap has one wheel entry until its bound expiry, given within the lag limit
  logic entry_missing;
  logic bound_overdue;
  always_comb begin
    entry_missing = 1'b0;
    bound_overdue = 1'b0;
    for (int record = 0; record < RECORDS; record++) begin
      if (rec_valid_r[record] && (rec_phase_r[record] != PHASE_DONE)) begin
        if (rec_place_r[record].level == LIST_NONE) entry_missing = 1'b1;
        if (tick_diff(now_r, rec_bound_r[record]) > LAG_LIMIT) bound_overdue = 1'b1;
      end
    end
  end

  property p_one_entry;
    @(posedge i_clk) disable iff (!i_rst_n) !entry_missing;
  endproperty
  a_one_entry :
  assert property (p_one_entry);

  property p_bound_met;
    @(posedge i_clk) disable iff (!i_rst_n || event_wait_r) !bound_overdue;
  endproperty
  a_bound_met :
  assert property (p_bound_met);

  property p_due_head_first;
    @(posedge i_clk) disable iff (!i_rst_n)
        !due_head_r[GAP_REC_W] |-> prev_r[due_head_r[GAP_REC_W-1:0]][GAP_REC_W];
  endproperty
  a_due_head_first :
  assert property (p_due_head_first);

  property p_open_count;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(open_count_r) == $countones(
        rec_valid_r
    );
  endproperty
  a_open_count :
  assert property (p_open_count);
`endif

endmodule
