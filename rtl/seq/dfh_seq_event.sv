module dfh_seq_event
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic                   i_quiesce,
    input logic                   i_timer,
    input logic                   i_reset,
    input logic                   i_snapshot,
    // events and snapshot packets read only some of the packet fields
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t               i_pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    // and part of the row
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_core_t              i_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   i_queue_empty,
    input logic                   i_ctrl_valid,
    input logic      [CTRL_W-1:0] i_ctrl,

    // snapshot packets, with the cover C = L + 1 against the bounds of the row
    input logic                  i_can_hold,
    input logic [    CELL_W-1:0] i_cell,
    input logic                  i_id_current,
    input logic [     SEQ_W-1:0] i_cover,
    input logic                  i_cover_stale,
    input logic [NUM_BOUNDS-1:0] i_cover_le,
    input logic [NUM_BOUNDS-1:0] i_cover_lt,

    output seq_steps_t               o_steps,
    output logic                     o_take_ctrl,
    output logic                     o_quiesce_direct,
    output logic                     o_deliver,
    output logic                     o_hold,
    output drop_reason_e             o_reason,
    output logic                     o_snap_active,
    output logic         [SEQ_W-1:0] o_snap_cover,
    output logic                     o_cover_set,
    output logic         [SEQ_W-1:0] o_timer_start,
    output logic         [SEQ_W-1:0] o_timer_end
);

  seq_steps_t                                        steps;
  logic                                              take_ctrl;
  logic                                              quiesce_direct;
  logic                                              timer_match;
  logic         [                 1:0]               timer_gap;
  logic                                              timer_reason;
  logic                                              wait_match;

  // snapshot
  logic                                              waiting;
  logic                                              session_ok;
  logic                                              accepted;
  logic                                              covers;
  logic         [     OPEN_GAPS_W-1:0]               closed;
  logic                                              straddle;
  logic                                              deliver;
  logic                                              hold;
  drop_reason_e                                      reason;
  logic                                              snap_active;
  logic         [           SEQ_W-1:0]               snap_cover;
  logic                                              cover_set;
  seq_gap_t     [GAPS_PER_CHANNEL-1:0]               shifted;
  logic         [GAPS_PER_CHANNEL-1:0][  CAND_W-1:0] shifted_start;
  logic         [GAPS_PER_CHANNEL-1:0][  CAND_W-1:0] shifted_end;
  elem_record_t                                      covered_record;
  logic         [                 1:0][APPEND_W-1:0] snap_appends;

  always_comb begin
    steps = first_steps(i_view);
    take_ctrl = 1'b0;
    quiesce_direct = 1'b0;
    timer_match = 1'b0;
    timer_gap = '0;
    timer_reason = 1'b0;
    wait_match = 1'b0;
    deliver = 1'b0;
    hold = 1'b0;
    reason = DROP_NONE;
    snap_active = i_view.snap_active;
    snap_cover = i_view.snap_cover;
    cover_set = 1'b0;

    // quiesce or reset-state, every open gap leaves as a marker so that its record and
    // segment are returned, and a quiesce item follows
    if (i_quiesce || i_reset) begin
      steps = close_gaps(
        steps,
        i_view.gaps,
        i_view.open_gaps,
        i_reset ? 8'(1 << FLAG_SESSION_END) : 8'(1 << FLAG_QUIESCE),
        i_pkt.line,
        i_pkt.port,
        i_pkt.timestamp
      );
      // with no control element free the item goes direct and can pass queued elements
      if (i_reset) begin
        quiesce_direct = 1'b0;
      end else if ((i_queue_empty && (i_view.open_gaps == '0)) || !i_ctrl_valid) begin
        quiesce_direct = 1'b1;
      end else begin
        steps = append_elem(
          steps,
          '0,
          ELEM_CTRL,
          ELEM_CTRL_BASE + ELEM_W'(i_ctrl),
          make_record(
            ITEM_QUIESCE, 1'b0, '0, i_pkt.line, i_pkt.port, i_pkt.timestamp, '0, '0
          ),
          1'b0,
          '0
        );
        take_ctrl = 1'b1;
      end
      steps.gaps = '0;
      steps.open = '0;
      steps.frontier = steps.high_mark;
      steps.source[BOUND_E] = steps.source[BOUND_H];
      snap_active = 1'b0;
    end

    // timer expiry, the gap becomes a marker in place when record and tag still match
    if (i_timer) begin
      case (expire_reason_e'(i_pkt.event_arg[9:8]))
        EXPIRE_BOUND, EXPIRE_RETRY_LIMIT: timer_reason = 1'b1;
        EXPIRE_LINE_WAIT: timer_reason = (i_pkt.cfg.recovery_mode == RECOVERY_MARK_LOST);
        default: timer_reason = 1'b0;
      endcase
      for (int gap = GAPS_PER_CHANNEL - 1; gap >= 0; gap--) begin
        if ((OPEN_GAPS_W'(gap) < i_view.open_gaps) && (i_view.gaps[gap].record == i_pkt.gap_record) &&
            (i_view.gaps[gap].tag == i_pkt.event_arg[TAG_W-1:0])) begin
          timer_match = timer_reason;
          wait_match  = (expire_reason_e'(i_pkt.event_arg[9:8]) == EXPIRE_SNAPSHOT_WAIT);
          timer_gap   = 2'(gap);
        end
      end

      // a snapshot wait only marks the gap
      if (wait_match) begin
        steps.gaps[timer_gap].waiting = 1'b1;
      end
      if (timer_match) begin
        // the only step of a timer event, so it is written to the first slot
        steps.uops[0] = make_uop(
          GOP_CLOSE,
          timer_gap == '0,
          (timer_gap == '0) ? '0 : steps.gaps[timer_gap-1].record,
          steps.gaps[timer_gap].record,
          '0,
          ELEM_GAP,
          ELEM_GAP_BASE + ELEM_W'(steps.gaps[timer_gap].record),
          make_record(
            ITEM_MARKER,
            1'b0,
            (expire_reason_e'(i_pkt.event_arg[9:8]) == EXPIRE_BOUND) ? 8'(1 << FLAG_GAP_BOUND) : 8'd0,
            i_pkt.line,
            i_pkt.port,
            i_pkt.timestamp,
            steps.gaps[timer_gap].start,
            steps.gaps[timer_gap].end_seq)
        );
        steps.range[0] = 1'b1;
        steps.count = 1;
        steps.upd[0] = close_update(steps.gaps[timer_gap]);
        steps.upd_valid[0] = 1'b1;
        steps.markers = 1'b1;
        if (timer_gap == '0) begin
          steps.appends  = steps.appends + 1'b1 + steps.gaps[0].segment;
          steps.appended = 1'b1;
        end else begin
          steps.gaps[timer_gap-1].segment =
              steps.gaps[timer_gap-1].segment + 1'b1 + steps.gaps[timer_gap].segment;
          steps.gaps[timer_gap-1].sum_tag.second_valid = 1'b1;
          steps.gaps[timer_gap-1].sum_tag.second = timer_gap;
          steps.gaps[timer_gap-1].sum_tag.ranged = 1'b1;
        end
        steps = remove_gap(steps, timer_gap);
      end
    end

    // snapshot packet, with the gaps that lie wholly below C and the one that straddles it
    covered_record = make_record(
      ITEM_MARKER,
      1'b0,
      8'(1 << FLAG_SNAPSHOT_COVERED),
      i_pkt.line,
      i_pkt.port,
      i_pkt.timestamp,
      i_view.frontier,
      i_cover
    );
    waiting = 1'b0;
    closed = '0;
    straddle = 1'b0;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (OPEN_GAPS_W'(gap) < i_view.open_gaps) begin
        waiting = waiting || i_view.gaps[gap].waiting;
        if (!i_cover_lt[BOUND_END+gap]) begin
          closed = OPEN_GAPS_W'(gap + 1);
        end
      end
    end
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if ((OPEN_GAPS_W'(gap) == closed) && (OPEN_GAPS_W'(gap) < i_view.open_gaps) &&
          !i_cover_le[BOUND_START+gap]) begin
        straddle = 1'b1;
      end
    end
    covers = !i_cover_le[BOUND_E];

    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      shifted[gap] = '0;
      shifted_start[gap] = CAND_W'(BOUND_START + gap);
      shifted_end[gap] = CAND_W'(BOUND_END + gap);
      for (int old_gap = 0; old_gap < GAPS_PER_CHANNEL; old_gap++) begin
        if (old_gap == gap + int'(closed)) begin
          shifted[gap] = i_view.gaps[old_gap];
          shifted_start[gap] = CAND_W'(BOUND_START + old_gap);
          shifted_end[gap] = CAND_W'(BOUND_END + old_gap);
        end
      end
    end

    // an empty session identifier comes from a snapshot descriptor without one
    session_ok = i_view.session_valid && (i_id_current || (i_pkt.session_id == '0));

    accepted   = 1'b0;
    if (i_snapshot) begin
      if (!session_ok) begin
        reason = DROP_STALE_SESSION;
      end else if (i_pkt.snap_begin && (!waiting || i_cover_le[BOUND_E])) begin
        reason = DROP_LINE_POLICY;
        snap_active = 1'b0;
      end else if (!i_pkt.snap_begin && !i_view.snap_active) begin
        reason = DROP_LINE_POLICY;
      end else if (!i_pkt.snap_begin && i_pkt.snap_end && i_cover_stale) begin
        // the cover compared in stage 2 was a begin packet's that did not store it
        reason = DROP_NO_ROOM;
      end else if (!i_pkt.heartbeat && !i_queue_empty && !i_can_hold) begin
        reason = DROP_NO_ROOM;
      end else if (i_pkt.snap_end && covers && (closed == '0) && !i_ctrl_valid) begin
        reason = DROP_NO_ROOM;
      end else begin
        accepted = 1'b1;
      end
    end

    snap_appends[0] = i_view.appends;
    snap_appends[1] = i_view.appends + 1'b1;
    if (accepted) begin
      if (i_pkt.snap_begin) begin
        snap_active = 1'b1;
        snap_cover  = i_cover;
        cover_set   = 1'b1;
      end

      // delivered at the frontier, E and H stay
      if (!i_pkt.heartbeat) begin
        if (i_queue_empty) begin
          deliver = 1'b1;
        end else begin
          hold = 1'b1;
          steps = add_step(
              steps, make_uop(GOP_APPEND, 1'b1, '0, '0, '0, ELEM_HELD, ELEM_W'(i_cell), '0), 1'b0);
          steps.appended = 1'b1;
        end
      end

      if (i_pkt.snap_end) begin
        snap_active = 1'b0;
        if (covers) begin
          steps.markers  = 1'b1;
          steps.appended = 1'b1;
          if (closed != '0) begin
            steps = add_step(
              steps,
              make_uop(
                GOP_CLOSE,
                1'b1,
                '0,
                i_view.gaps[0].record,
                '0,
                ELEM_GAP,
                ELEM_GAP_BASE + ELEM_W'(i_view.gaps[0].record),
                covered_record
              ),
              1'b1
            );
            for (int held = 0; held < 2; held++) begin
              snap_appends[held] = snap_appends[held] + 1'b1 + i_view.gaps[0].segment;
            end
          end else begin
            steps = add_step(
              steps,
              make_uop(
                GOP_APPEND,
                1'b1,
                '0,
                '0,
                '0,
                ELEM_CTRL,
                ELEM_CTRL_BASE + ELEM_W'(i_ctrl),
                covered_record
              ),
              1'b1
            );
            for (int held = 0; held < 2; held++) begin
              snap_appends[held] = snap_appends[held] + 1'b1;
            end
            take_ctrl = 1'b1;
          end

          for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
            if (OPEN_GAPS_W'(gap) < closed) begin
              if (gap != 0) begin
                steps = add_step(
                  steps,
                  make_uop(
                    GOP_CLOSE, 1'b1, '0, i_view.gaps[gap].record, '0, ELEM_NONE, '0, '0
                  ),
                  1'b0
                );
                for (int held = 0; held < 2; held++) begin
                  snap_appends[held] = snap_appends[held] + i_view.gaps[gap].segment;
                end
              end
              steps = add_update(steps, close_update(i_view.gaps[gap]));
            end
          end

          steps.gaps = shifted;
          steps.open = i_view.open_gaps - closed;
          for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
            steps.source[BOUND_START+gap] = shifted_start[gap];
            steps.source[BOUND_END+gap]   = shifted_end[gap];
          end
          if (straddle) begin
            steps.gaps[0].start = i_cover;
            steps.source[BOUND_START] = CAND_W'(CAND_COVER);
            steps = add_update(steps, change_update(steps.gaps[0]));
          end
          if (!i_cover_le[BOUND_H]) begin
            steps.high_mark = i_cover;
            steps.source[BOUND_H] = CAND_W'(CAND_COVER);
          end
          if (steps.open != '0) begin
            steps.frontier = steps.gaps[0].start;
            steps.source[BOUND_E] = steps.source[BOUND_START];
          end else begin
            steps.frontier = steps.high_mark;
            steps.source[BOUND_E] = steps.source[BOUND_H];
          end
        end
      end

      // The hold follows the pop report, which arrives late in the cycle. The appends are
      // therefore summed with and without it, and the hold only selects.
      steps.appends = ({APPEND_W{hold}} & snap_appends[1]) | ({APPEND_W{!hold}} & snap_appends[0]);
    end

  end

  assign o_steps = steps;

  // the range of the gap that a timer expiry turns into a marker
  always_comb begin
    o_timer_start = '0;
    o_timer_end   = '0;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (2'(gap) == timer_gap) begin
        o_timer_start = i_view.gaps[gap].start;
        o_timer_end   = i_view.gaps[gap].end_seq;
      end
    end
  end
  assign o_take_ctrl = take_ctrl;
  assign o_quiesce_direct = quiesce_direct;
  assign o_deliver = deliver;
  assign o_hold = hold;
  assign o_reason = reason;
  assign o_snap_active = snap_active;
  assign o_snap_cover = snap_cover;
  assign o_cover_set = cover_set;

endmodule
