module dfh_seq_decide
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic      i_valid,
    // the packet is passed whole, and its last-applied field is used a stage earlier
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t  i_pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_prep_t i_prep,
    input seq_look_t i_look,

    // offers
    input  logic                 i_cell_valid,
    input  logic [   CELL_W-1:0] i_cell,
    input  logic                 i_rec_valid,
    input  logic [GAP_REC_W-1:0] i_rec,
    input  logic [    TAG_W-1:0] i_rec_tag,
    input  logic                 i_ctrl_valid,
    input  logic [   CTRL_W-1:0] i_ctrl,
    input  logic                 i_ctrl_second_valid,
    input  logic [   CTRL_W-1:0] i_ctrl_second,
    output logic                 o_cell_take,
    output logic                 o_rec_take,
    output logic                 o_ctrl_take,
    output logic                 o_ctrl_second_take,

    output seq_core_t                  o_core,
    output seq_outcome_t               o_outcome,
    output logic           [SEQ_W-1:0] o_first_seq,
    output logic                       o_line_update,
    output logic                       o_status,
    output logic                       o_dec_valid,
    output port_decision_t             o_dec,
    output logic                       o_dlv_valid,
    output dlv_entry_t                 o_dlv,
    output logic                       o_cnt_valid,
    output cnt_event_t                 o_cnt,
    output logic                       o_halt,
    output seq_gap_out_t               o_gap
);

  localparam logic [OPEN_GAPS_W-1:0] MAX_OPEN = OPEN_GAPS_W'(GAPS_PER_CHANNEL);
  localparam int PAIRS = GAPS_PER_CHANNEL * GAPS_PER_CHANNEL;

  seq_prep_t                                         prep;
  logic                                              is_packet;
  logic                                              is_reset;
  logic                                              is_quiesce;
  logic                                              is_timer;
  logic                                              is_snapshot;
  seq_core_t                                         view;
  seq_cmp_t                                          view_e_cmp;
  seq_cmp_t                                          view_h_cmp;
  logic                                              id_current;
  logic                                              id_previous;
  logic                                              fresh;
  logic                                              queue_empty;
  logic                                              quota_ok;
  logic                                              room_ok;
  logic                                              view_relevant;
  logic                                              view_above_high;
  logic                                              view_end_above_high;
  logic         [GAPS_PER_CHANNEL-1:0]               overlap;
  logic                                              in_gap;
  logic         [                 1:0]               target;
  seq_fill_e                                         fill;
  logic                                              run;
  logic         [     OPEN_GAPS_W-1:0]               far_gap;
  logic         [                 1:0]               ahead_gap;
  logic                                              far_front;
  logic                                              far_close;

  // quiesce, timer, reset-state and snapshot steps
  seq_steps_t                                        event_steps;
  logic                                              event_take_ctrl;
  logic                                              event_quiesce_direct;
  logic                                              event_deliver;
  logic                                              event_hold;
  drop_reason_e                                      event_reason;
  logic                                              event_snap_active;
  logic         [           SEQ_W-1:0]               event_snap_cover;
  logic                                              event_cover_set;
  logic         [           SEQ_W-1:0]               event_timer_start;
  logic         [           SEQ_W-1:0]               event_timer_end;
  logic         [           SEQ_W-1:0]               lost_from;
  logic         [           SEQ_W-1:0]               lost_upto;
  logic         [      NUM_BOUNDS-1:0]               cover_le;
  logic         [      NUM_BOUNDS-1:0]               cover_lt;
  logic                                              cover_stale;

  // checks before sequencing and the widened range
  logic                                              disabled;
  logic                                              reached;
  logic                                              line_drop;
  logic                                              live;
  logic                                              stale;
  logic                                              halt;
  logic                                              restart;
  logic                                              start;
  logic                                              join_first;
  logic                                              start_queued;
  logic         [     OPEN_GAPS_W-1:0]               closed;
  logic                                              wide;
  logic         [           SEQ_W-1:0]               first_seq;
  logic         [           SEQ_W-1:0]               end_seq;
  seq_hi_e                                           first_hi_sel;
  seq_hi_e                                           end_hi_sel;
  logic                                              relevant;
  logic                                              above_high;
  logic                                              end_above_high;
  logic         [           SEQ_W-1:0]               start_seq;

  // decision
  seq_steps_t                                        steps;
  seq_verdict_t                                      verdict;
  logic         [     OPEN_GAPS_W-1:0]               behind;
  logic                                              take_rec;
  logic                                              take_ctrl;
  logic                                              take_ctrl_second;
  logic                                              extended;
  logic                                              can_hold;
  logic                                              rec_ok;
  logic                                              ctrl_left;
  logic         [          CTRL_W-1:0]               ctrl_lost;
  logic                                              queue_empty_work;
  logic                                              run_direct;
  logic         [           SEQ_W-1:0]               s_point;
  logic         [           SEQ_W-1:0]               e_point;

  // segment sums of the row as read
  logic         [GAPS_PER_CHANNEL-1:0][APPEND_W-1:0] segment_one;
  logic         [GAPS_PER_CHANNEL-2:0][APPEND_W-1:0] segment_merge;
  logic         [GAPS_PER_CHANNEL-1:0][APPEND_W-1:0] segment_front;
  logic         [           PAIRS-1:0][APPEND_W-1:0] segment_pair;
  logic         [        APPEND_W-1:0]               far_segment;
  logic         [        APPEND_W-1:0]               far_one;
  logic         [        APPEND_W-1:0]               run_front;
  logic         [GAPS_PER_CHANNEL-1:0]               run_segments;
  logic         [     OPEN_GAPS_W-1:0]               run_low;
  logic         [     OPEN_GAPS_W-1:0]               run_removed;
  seq_gap_t     [GAPS_PER_CHANNEL-1:0]               run_gaps;
  logic         [      NUM_BOUNDS-1:0][  CAND_W-1:0] run_source;
  logic         [        APPEND_W-1:0]               last_one;
  logic         [        APPEND_W-1:0]               last_two;
  logic                                              last_at_high;

  // the last gap is read for its record, tag and bounds
  /* verilator lint_off UNUSEDSIGNAL */
  seq_gap_t                                          last_gap;
  /* verilator lint_on UNUSEDSIGNAL */
`ifndef SYNTHESIS
  seq_gap_t [GAPS_PER_CHANNEL-1:0] gaps_stepped;
  logic                            sums_current;
`endif

  assign prep = i_prep;

  assign is_packet = i_valid && (i_pkt.kind == EVENT_NONE);
  assign is_reset = i_valid && (i_pkt.kind == EVENT_CHANNEL_RESET);

  // events with list steps of their own, reset-state included
  always_comb begin
    is_quiesce = i_valid && (i_pkt.kind == EVENT_QUIESCE);
    is_timer   = i_valid && (i_pkt.kind == EVENT_TIMER);
  end

  dfh_seq_event u_event (
      .i_quiesce       (is_quiesce),
      .i_timer         (is_timer),
      .i_reset         (is_reset),
      .i_snapshot      (is_snapshot),
      .i_pkt           (i_pkt),
      .i_view          (view),
      .i_queue_empty   (queue_empty),
      .i_ctrl_valid    (i_ctrl_valid),
      .i_ctrl          (i_ctrl),
      .i_can_hold      (can_hold),
      .i_cell          (i_cell),
      .i_id_current    (id_current),
      .i_cover         (prep.cover_seq),
      .i_cover_stale   (cover_stale),
      .i_cover_le      (cover_le),
      .i_cover_lt      (cover_lt),
      .o_steps         (event_steps),
      .o_take_ctrl     (event_take_ctrl),
      .o_quiesce_direct(event_quiesce_direct),
      .o_deliver       (event_deliver),
      .o_hold          (event_hold),
      .o_reason        (event_reason),
      .o_snap_active   (event_snap_active),
      .o_snap_cover    (event_snap_cover),
      .o_cover_set     (event_cover_set),
      .o_timer_start   (event_timer_start),
      .o_timer_end     (event_timer_end)
  );

  // The range that a queued lost range or a timer marker adds to a segment's lost count. Its
  // ends are kept and subtracted by the next decision, because the first sequence comes late.
  assign lost_from = (i_pkt.kind == EVENT_TIMER) ? event_timer_start : view.high_mark;
  assign lost_upto = (i_pkt.kind == EVENT_TIMER) ? event_timer_end : first_seq;

  always_comb begin
    view                = i_look.view;
    view_e_cmp          = i_look.e_cmp;
    view_h_cmp          = i_look.h_cmp;
    id_current          = i_look.id_current;
    id_previous         = i_look.id_previous;
    fresh               = i_look.fresh;
    queue_empty         = i_look.queue_empty;
    quota_ok            = i_look.quota_ok;
    room_ok             = i_look.room_ok;
    view_relevant       = i_look.relevant;
    view_above_high     = i_look.above_high;
    view_end_above_high = i_look.end_above_high;
    overlap             = i_look.overlap;
    target              = i_look.target;
    fill                = i_look.fill;
    run                 = i_look.run;
    far_gap             = i_look.far_gap;
    far_front           = i_look.far_front;
    far_close           = i_look.far_close;
    // the gap in front of the target, kept to two bits so that no index leaves the row
    ahead_gap           = target - 1'b1;
    cover_le            = i_look.cover_le;
    cover_lt            = i_look.cover_lt;
    cover_stale         = i_look.cover_stale;
  end

  // A held element behind a gap adds to its segment. The sums are taken from the row as
  // read, in parallel with the decision, because a carry chain after the choice of the gap
  // does not fit the decision loop. Elements are appended behind the last gap only while no
  // session starts, and then the last gap is the row's own.
  always_comb begin
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      segment_one[gap] = view.gaps[gap].segment + 1'b1;
    end
    for (int gap = 0; gap < GAPS_PER_CHANNEL - 1; gap++) begin
      segment_merge[gap] = view.gaps[gap].segment + 1'b1 + view.gaps[gap+1].segment;
    end

    // no gap lies in front of gap 0, and append_elem ignores the sum there
    segment_front[0] = '0;
    for (int gap = 1; gap < GAPS_PER_CHANNEL; gap++) begin
      segment_front[gap] = segment_one[gap-1];
    end

    // a run's packet and the far gap's segment, behind the gap before the target
    for (int low = 0; low < GAPS_PER_CHANNEL; low++) begin
      for (int high = 0; high < GAPS_PER_CHANNEL; high++) begin
        segment_pair[low*GAPS_PER_CHANNEL+high] =
            view.gaps[low].segment + 1'b1 + view.gaps[high].segment;
      end
    end
    far_segment = '0;
    far_one = APPEND_W'(1);
    run_front = '0;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (far_close && (OPEN_GAPS_W'(gap) == far_gap)) begin
        far_segment = view.gaps[gap].segment;
        far_one = segment_one[gap];
      end
    end
    for (int low = 0; low < GAPS_PER_CHANNEL; low++) begin
      if (OPEN_GAPS_W'(low + 1) == OPEN_GAPS_W'(target)) begin
        run_front = segment_one[low];
        for (int high = 0; high < GAPS_PER_CHANNEL; high++) begin
          if (far_close && (OPEN_GAPS_W'(high) == far_gap)) begin
            run_front = segment_pair[low*GAPS_PER_CHANNEL+high];
          end
        end
      end
    end

    last_one = '0;
    last_two = '0;
    last_gap = '0;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (OPEN_GAPS_W'(gap + 1) == view.open_gaps) begin
        last_one = segment_one[gap];
        last_two = view.gaps[gap].segment + APPEND_W'(2);
        last_gap = view.gaps[gap];
      end
    end

    // A refused packet may extend the last gap when it ends at H with nothing held behind
    // it. The test is taken here from the row as read, off the decision path, and holds
    // only while no session starts.
    last_at_high = (view.open_gaps != '0) && (last_gap.end_seq == view.high_mark) &&
        (last_gap.segment == '0);

    // the segments that a run discards, whatever they hold
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      run_segments[gap] = (OPEN_GAPS_W'(gap) >= OPEN_GAPS_W'(target)) &&
          (OPEN_GAPS_W'(gap) < far_gap);
    end
  end

  assign in_gap   = (overlap != '0) && !i_pkt.heartbeat;
  assign can_hold = i_cell_valid && quota_ok && room_ok;

  dfh_seq_admit u_admit (
      .i_packet        (is_packet),
      .i_pkt           (i_pkt),
      .i_prep          (prep),
      .i_view          (view),
      .i_e_cmp         (view_e_cmp),
      .i_h_cmp         (view_h_cmp),
      .i_id_current    (id_current),
      .i_id_previous   (id_previous),
      .i_fresh         (fresh),
      .i_in_gap        (in_gap),
      .i_queue_empty   (queue_empty),
      .i_relevant      (view_relevant),
      .i_above_high    (view_above_high),
      .i_end_above_high(view_end_above_high),
      .o_disabled      (disabled),
      .o_reached       (reached),
      .o_line_drop     (line_drop),
      .o_live          (live),
      .o_snapshot      (is_snapshot),
      .o_stale         (stale),
      .o_halt          (halt),
      .o_restart       (restart),
      .o_start         (start),
      .o_join_first    (join_first),
      .o_closed        (closed),
      .o_start_queued  (start_queued),
      .o_wide          (wide),
      .o_first_seq     (first_seq),
      .o_end_seq       (end_seq),
      .o_first_hi      (first_hi_sel),
      .o_end_hi        (end_hi_sel),
      .o_relevant      (relevant),
      .o_above_high    (above_high),
      .o_end_above_high(end_above_high),
      .o_start_seq     (start_seq)
  );

  // decision and the list steps it takes
  always_comb begin
    steps = first_steps(view);
    verdict = '0;
    verdict.reason = DROP_NONE;
    take_rec = 1'b0;
    take_ctrl = 1'b0;
    take_ctrl_second = 1'b0;
    extended = 1'b0;
    s_point = first_seq;
    e_point = end_seq;
    behind = OPEN_GAPS_W'(target);
    run_gaps = view.gaps;
    run_source = steps.source;
    run_low = '0;
    run_removed = '0;
`ifndef SYNTHESIS
    gaps_stepped = '0;
    sums_current = 1'b1;
`endif

    queue_empty_work = queue_empty && !start_queued;
    run_direct = (target == '0) && (fill == FILL_CLOSE) && queue_empty_work;
    // a queued session start has the first control element, so its lost range takes the second
    ctrl_left = start_queued ? i_ctrl_second_valid : i_ctrl_valid;
    ctrl_lost = start_queued ? i_ctrl_second : i_ctrl;
    rec_ok = i_rec_valid && (start ? (closed < MAX_OPEN) : (view.open_gaps < MAX_OPEN));

    if (is_packet) begin
      if (!i_pkt.hit) begin
        verdict.reason = DROP_LOOKUP_MISS;
      end else if (disabled) begin
        verdict.reason = DROP_DISABLED;
      end else if (i_pkt.malformed) begin
        verdict.reason = DROP_MALFORMED;
      end else if (line_drop) begin
        verdict.reason = DROP_LINE_POLICY;
      end else if (!live) begin
        // snapshot packets take their steps from the event unit
        verdict.reason = DROP_NONE;
      end else if (stale) begin
        verdict.reason = DROP_STALE_SESSION;
      end else if (halt) begin
        verdict.reason = DROP_DISABLED;
      end else if (start_queued && !i_ctrl_valid) begin
        // a session start behind queued elements needs a control element
        verdict.reason = DROP_NO_ROOM;
      end else begin

        // session start, the old gaps leave as markers first
        if (start) begin
          steps = close_gaps(
            steps,
            view.gaps,
            closed,
            8'(1 << FLAG_SESSION_END),
            i_pkt.line,
            i_pkt.port,
            i_pkt.timestamp
          );
          if (start_queued) begin
            steps = append_elem(
              steps,
              '0,
              ELEM_CTRL,
              ELEM_CTRL_BASE + ELEM_W'(i_ctrl),
              make_record(
                ITEM_MARKER, 1'b1, '0, i_pkt.line, i_pkt.port, i_pkt.timestamp, start_seq, start_seq
              ),
              1'b1,
              '0
            );
            take_ctrl = 1'b1;
          end else begin
            verdict.start_direct = 1'b1;
          end
          steps.gaps = '0;
          steps.open = '0;
          steps.frontier = start_seq;
          steps.high_mark = start_seq;
          steps.source[BOUND_E] = CAND_W'(join_first ? CAND_S : CAND_FIRST);
          steps.source[BOUND_H] = steps.source[BOUND_E];
        end

        if (i_pkt.heartbeat) begin

          // heartbeat, a missing range up to its next expected sequence
          if (above_high) begin
            verdict.gap_found = 1'b1;
            if (!wide && rec_ok) begin
              steps =
                  add_step(steps, make_uop(GOP_OPEN, 1'b0, '0, i_rec, '0, ELEM_NONE, '0, '0), 1'b0);
              steps = open_gap(steps, i_rec, i_rec_tag, s_point, '0, CAND_W'(CAND_S));
              take_rec = 1'b1;
              steps.high_mark = s_point;
              steps.source[BOUND_H] = CAND_W'(CAND_S);
            end else if (!wide && (steps.open != '0)) begin
              steps = discard_last(steps, s_point, '0, CAND_W'(CAND_S));
              steps.high_mark = s_point;
              steps.source[BOUND_H] = CAND_W'(CAND_S);
            end else if ((steps.open == '0) && queue_empty_work) begin
              verdict.marker_direct = 1'b1;
              verdict.lost_start = steps.high_mark;
              verdict.marker_end = s_point;
              steps.frontier = s_point;
              steps.high_mark = s_point;
              steps.source[BOUND_E] = CAND_W'(CAND_S);
              steps.source[BOUND_H] = CAND_W'(CAND_S);
            end else if (ctrl_left) begin
`ifndef SYNTHESIS
              gaps_stepped = steps.gaps;
`endif
              steps = append_lost(steps, ctrl_lost, i_pkt.line, i_pkt.port, i_pkt.timestamp,
                                  s_point, last_one);
`ifndef SYNTHESIS
              sums_current &= segment_grown(gaps_stepped, steps.gaps, steps.open, APPEND_W'(1));
`endif
              take_ctrl = 1'b1;
              take_ctrl_second = start_queued;
              if (steps.open == '0) begin
                steps.frontier = s_point;
                steps.source[BOUND_E] = CAND_W'(CAND_S);
              end
              steps.high_mark = s_point;
              steps.source[BOUND_H] = CAND_W'(CAND_S);
            end else begin
              verdict.gap_found = 1'b0;
            end
          end

        end else if (!relevant || (!(start ? 1'b0 : (overlap != '0)) && !end_above_high)) begin
          verdict.reason = DROP_DUPLICATE;

        end else if (!start && run && (run_direct || can_hold || !end_above_high)) begin

          // Through a gap and the segments that it covers whole. The packet takes the
          // place of those segments, the gaps it covers close, and the far gap is trimmed or
          // closed. The segments are merged into the target's and discarded in one step.
          // A run past H that can be neither delivered nor held falls through to the branch
          // from H on, so that its refusal covers [H, e) like any other.
          verdict.kept = 1'b1;
          verdict.kept_start = (fill == FILL_CLOSE) ? steps.gaps[target].start : s_point;
          verdict.kept_end = e_point;
          for (int gap = 1; gap < GAPS_PER_CHANNEL; gap++) begin
            if (far_close && (OPEN_GAPS_W'(gap) == far_gap)) begin
              verdict.kept_end = steps.gaps[gap].end_seq;
            end
          end
          if (run_direct) begin
            verdict.deliver = 1'b1;
          end else if (can_hold) begin
            verdict.hold = 1'b1;
          end else begin
            verdict.reason = DROP_NO_ROOM;
            verdict.kept   = 1'b0;
          end

          if (verdict.deliver || verdict.hold) begin
            run_gaps   = steps.gaps;
            run_source = steps.source;

            // covered gaps merge into the target's segment, which is then discarded
            for (int gap = 1; gap < GAPS_PER_CHANNEL; gap++) begin
              if ((gap > int'(target)) && (OPEN_GAPS_W'(gap) < far_gap)) begin
                steps = add_step(
                  steps,
                  make_uop(
                    GOP_CLOSE,
                    1'b0,
                    run_gaps[target].record,
                    run_gaps[gap].record,
                    '0,
                    ELEM_NONE,
                    '0,
                    '0
                  ),
                  1'b0
                );
                steps = add_update(steps, close_update(run_gaps[gap]));
              end
            end
            steps = add_step(
              steps,
              make_uop(
                GOP_DISCARD, 1'b0, '0, run_gaps[target].record, '0, ELEM_NONE, '0, '0
              ),
              1'b0
            );
            steps.discard_run = 1'b1;

            // the far gap's own segment stays behind the packet
            for (int gap = 1; gap < GAPS_PER_CHANNEL; gap++) begin
              if (far_close && (OPEN_GAPS_W'(gap) == far_gap)) begin
                steps = add_step(
                  steps,
                  make_uop(
                    GOP_CLOSE,
                    1'b0,
                    run_gaps[target].record,
                    run_gaps[gap].record,
                    '0,
                    ELEM_NONE,
                    '0,
                    '0
                  ),
                  1'b0
                );
                steps = add_update(steps, close_update(run_gaps[gap]));
              end
            end

            // the packet, at the head of the target's segment or behind the gap before it
            if (fill == FILL_BACK) begin
              steps = add_step(
                steps,
                make_uop(
                  GOP_PREPEND, 1'b0, '0, run_gaps[target].record, '0, ELEM_HELD, ELEM_W'(i_cell), '0
                ),
                1'b0
              );
              run_gaps[target].end_seq = s_point;
              run_gaps[target].segment = far_one;
              run_gaps[target].sum_tag = '0;
              for (int gap = 1; gap < GAPS_PER_CHANNEL; gap++) begin
                if (far_close && (OPEN_GAPS_W'(gap) == far_gap)) begin
                  run_gaps[target].sum_tag = run_gaps[gap].sum_tag;
                end
              end
              run_gaps[target].sum_tag.held = 1'b1;
              run_source[BOUND_END+int'(target)] = CAND_W'(CAND_S);
              steps = add_update(steps, change_update(run_gaps[target]));
            end else begin
              steps = add_step(
                steps,
                make_uop(
                  GOP_CLOSE,
                  target == '0,
                  (target == '0) ? '0 : run_gaps[ahead_gap].record,
                  run_gaps[target].record,
                  '0,
                  verdict.deliver ? ELEM_NONE : ELEM_HELD,
                  verdict.deliver ? '0 : ELEM_W'(i_cell),
                  '0
                ),
                1'b0
              );
              steps = add_update(steps, close_update(run_gaps[target]));
              if (target == '0) begin
                steps.appends  = steps.appends + (verdict.deliver ? far_segment : far_one);
                steps.appended = !verdict.deliver || far_close;
              end else begin
                run_gaps[ahead_gap].segment = run_front;
                run_gaps[ahead_gap].sum_tag.second_valid = far_close;
                run_gaps[ahead_gap].sum_tag.second = far_gap[1:0];
                run_gaps[ahead_gap].sum_tag.held = 1'b1;
              end
            end

            for (int gap = 1; gap < GAPS_PER_CHANNEL; gap++) begin
              if (far_front && (OPEN_GAPS_W'(gap) == far_gap)) begin
                run_gaps[gap].start = e_point;
                run_source[BOUND_START+gap] = CAND_W'(CAND_END);
                steps = add_update(steps, change_update(run_gaps[gap]));
              end
            end

            // the closed gaps leave the row, those behind them move up
            run_low = (fill == FILL_CLOSE) ? OPEN_GAPS_W'(target) : (OPEN_GAPS_W'(target) + 1'b1);
            run_removed = (far_close ? (far_gap + 1'b1) : far_gap) - run_low;
            for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
              if (OPEN_GAPS_W'(gap) >= run_low) begin
                steps.gaps[gap] = '0;
                steps.source[BOUND_START+gap] = CAND_W'(BOUND_START + gap);
                steps.source[BOUND_END+gap] = CAND_W'(BOUND_END + gap);
                for (int from = 0; from < GAPS_PER_CHANNEL; from ++) begin
                  if (OPEN_GAPS_W'(from) == OPEN_GAPS_W'(gap) + run_removed) begin
                    steps.gaps[gap] = run_gaps[from];
                    steps.source[BOUND_START+gap] = run_source[BOUND_START+from];
                    steps.source[BOUND_END+gap] = run_source[BOUND_END+from];
                  end
                end
              end else begin
                steps.gaps[gap] = run_gaps[gap];
                steps.source[BOUND_START+gap] = run_source[BOUND_START+gap];
                steps.source[BOUND_END+gap] = run_source[BOUND_END+gap];
              end
            end
            steps.open = steps.open - run_removed;

            // H follows a packet that ran past the last gap, and E the first gap left
            if (far_gap == view.open_gaps) begin
              steps.high_mark = e_point;
              steps.source[BOUND_H] = CAND_W'(CAND_END);
            end
            if (run_low == '0) begin
              if (steps.open == '0) begin
                steps.frontier = steps.high_mark;
                steps.source[BOUND_E] = steps.source[BOUND_H];
              end else begin
                steps.frontier = steps.gaps[0].start;
                steps.source[BOUND_E] = steps.source[BOUND_START];
              end
            end
          end

        end else if (!start && (overlap != '0) && !run) begin

          // inside an open gap
          verdict.kept = 1'b1;
          verdict.kept_start = ((fill == FILL_CLOSE) || (fill == FILL_FRONT)) ?
              steps.gaps[target].start : s_point;
          verdict.kept_end = ((fill == FILL_CLOSE) || (fill == FILL_BACK)) ?
              steps.gaps[target].end_seq : e_point;
          if ((target == '0) && ((fill == FILL_CLOSE) || (fill == FILL_FRONT)) && queue_empty_work)
          begin
            verdict.deliver = 1'b1;
            if (fill == FILL_CLOSE) begin
              steps = add_step(
                steps,
                make_uop(
                  GOP_CLOSE, 1'b1, '0, steps.gaps[0].record, '0, ELEM_NONE, '0, '0
                ),
                1'b0
              );
              steps.appends = steps.appends + steps.gaps[0].segment;
              steps.appended = (steps.gaps[0].segment != '0);
            end
          end else if (!can_hold || ((fill == FILL_SPLIT) && !rec_ok)) begin
            verdict.reason = DROP_NO_ROOM;
            verdict.kept   = 1'b0;
          end else begin
            verdict.hold = 1'b1;
`ifndef SYNTHESIS
            gaps_stepped = steps.gaps;
`endif
            case (fill)
              FILL_CLOSE: begin
                steps = add_step(
                  steps,
                  make_uop(
                    GOP_CLOSE,
                    target == '0,
                    (target == '0) ? '0 : steps.gaps[target-1].record,
                    steps.gaps[target].record,
                    '0,
                    ELEM_HELD,
                    ELEM_W'(i_cell),
                    '0
                  ),
                  1'b0
                );
                if (target == '0) begin
                  steps.appends  = steps.appends + 1'b1 + steps.gaps[0].segment;
                  steps.appended = 1'b1;
                end else begin
                  steps.gaps[target-1].segment = segment_merge[target-1];
                  steps.gaps[ahead_gap].sum_tag.second_valid =
                      steps.gaps[target].sum_tag.first_valid;
                  steps.gaps[ahead_gap].sum_tag.second = steps.gaps[target].sum_tag.first;
                  steps.gaps[ahead_gap].sum_tag.held = 1'b1;
                end
              end
              FILL_FRONT: begin
                steps = append_elem(steps, behind, ELEM_HELD, ELEM_W'(i_cell), '0, 1'b0,
                                    segment_front[target]);
              end
              FILL_BACK: begin
                steps = add_step(
                  steps,
                  make_uop(
                    GOP_PREPEND,
                    1'b0,
                    '0,
                    steps.gaps[target].record,
                    '0,
                    ELEM_HELD,
                    ELEM_W'(i_cell),
                    '0
                  ),
                  1'b0
                );
                steps.gaps[target].segment = segment_one[target];
                steps.gaps[target].sum_tag.held = 1'b1;
              end
              default: begin
                steps = add_step(
                  steps,
                  make_uop(
                    GOP_SPLIT,
                    1'b0,
                    '0,
                    steps.gaps[target].record,
                    i_rec,
                    ELEM_HELD,
                    ELEM_W'(i_cell),
                    '0
                  ),
                  1'b0
                );
                take_rec = 1'b1;
              end
            endcase
`ifndef SYNTHESIS
            case (fill)
              FILL_CLOSE: begin
                sums_current &= segment_grown(
                    gaps_stepped,
                    steps.gaps,
                    OPEN_GAPS_W'(target),
                    APPEND_W'(1) + gaps_stepped[target].segment
                );
              end
              FILL_FRONT: begin
                sums_current &= segment_grown(gaps_stepped, steps.gaps, behind, APPEND_W'(1));
              end
              FILL_BACK: begin
                sums_current &= segment_grown(gaps_stepped, steps.gaps, OPEN_GAPS_W'(target) + 1'b1,
                                              APPEND_W'(1));
              end
              default: begin
              end
            endcase
`endif
          end

          // the gap's new bounds
          if (verdict.deliver || verdict.hold) begin
            case (fill)
              FILL_CLOSE: begin
                steps = add_update(steps, close_update(steps.gaps[target]));
                steps = remove_gap(steps, target);
              end
              FILL_FRONT: begin
                steps.gaps[target].start = e_point;
                steps.source[BOUND_START+int'(target)] = CAND_W'(CAND_END);
                steps = add_update(steps, change_update(steps.gaps[target]));
                if (target == '0) begin
                  steps.frontier = e_point;
                  steps.source[BOUND_E] = CAND_W'(CAND_END);
                end
              end
              FILL_BACK: begin
                steps.gaps[target].end_seq = s_point;
                steps.source[BOUND_END+int'(target)] = CAND_W'(CAND_S);
                steps = add_update(steps, change_update(steps.gaps[target]));
              end
              default: begin
                steps = add_update(
                  steps,
                  make_update(
                    GUPD_CHANGE,
                    steps.gaps[target].record,
                    steps.gaps[target].tag,
                    '0,
                    steps.gaps[target].start,
                    s_point)
                );
                steps = add_update(
                  steps,
                  make_update(
                    GUPD_SPLIT,
                    i_rec,
                    i_rec_tag,
                    steps.gaps[target].record,
                    e_point,
                    steps.gaps[target].end_seq)
                );
                for (int gap = GAPS_PER_CHANNEL - 1; gap > 0; gap--) begin
                  if (gap > int'(target) + 1) begin
                    steps.gaps[gap] = steps.gaps[gap-1];
                    steps.source[BOUND_START+gap] = steps.source[BOUND_START+gap-1];
                    steps.source[BOUND_END+gap] = steps.source[BOUND_END+gap-1];
                  end
                end
                steps.gaps[target+1] = '{
                    record: i_rec,
                    tag: i_rec_tag,
                    start: e_point,
                    end_seq: steps.gaps[target].end_seq,
                    segment: steps.gaps[target].segment,
                    sum_tag: steps.gaps[target].sum_tag,
                    waiting: steps.gaps[target].waiting
                };
                steps.source[BOUND_START+int'(target)+1] = CAND_W'(CAND_END);
                steps.source[BOUND_END+int'(target)+1] = steps.source[BOUND_END+int'(target)];
                steps.gaps[target].end_seq = s_point;
                steps.gaps[target].segment = 1;
                steps.gaps[target].sum_tag = '{held: 1'b1, default: '0};
                steps.source[BOUND_END+int'(target)] = CAND_W'(CAND_S);
                steps.open = steps.open + 1'b1;
              end
            endcase
          end

        end else if (!above_high) begin

          // from the high mark on, or a refused run past it
          verdict.kept = 1'b1;
          verdict.kept_start = steps.high_mark;
          verdict.kept_end = e_point;
          if ((steps.open == '0) && queue_empty_work) begin
            verdict.deliver = 1'b1;
          end else if (can_hold) begin
            verdict.hold = 1'b1;
`ifndef SYNTHESIS
            gaps_stepped = steps.gaps;
`endif
            steps = append_elem(steps, steps.open, ELEM_HELD, ELEM_W'(i_cell), '0, 1'b0, last_one);
`ifndef SYNTHESIS
            sums_current &= segment_grown(gaps_stepped, steps.gaps, steps.open, APPEND_W'(1));
`endif
          end else if (!start && last_at_high) begin
            // refused, the last gap grows over the packet
            extended = 1'b1;
            steps.gaps[view.open_gaps-1].end_seq = e_point;
            steps.source[BOUND_END+int'(view.open_gaps)-1] = CAND_W'(CAND_END);
            steps = add_update(
              steps,
              make_update(
                GUPD_CHANGE, last_gap.record, last_gap.tag, '0, last_gap.start, e_point)
            );
          end else if (rec_ok) begin
            // refused, a new gap is opened over the packet
            extended = 1'b1;
            steps =
                add_step(steps, make_uop(GOP_OPEN, 1'b0, '0, i_rec, '0, ELEM_NONE, '0, '0), 1'b0);
            steps = open_gap(steps, i_rec, i_rec_tag, e_point, '0, CAND_W'(CAND_END));
            take_rec = 1'b1;
          end else if (steps.open != '0) begin
            extended = 1'b1;
            steps = discard_last(steps, e_point, '0, CAND_W'(CAND_END));
          end else if (ctrl_left) begin
            // refused with no gap and no record, the range is lost at once
            extended = 1'b1;
            take_ctrl = 1'b1;
            take_ctrl_second = start_queued;
`ifndef SYNTHESIS
            gaps_stepped = steps.gaps;
`endif
            steps = append_lost(steps, ctrl_lost, i_pkt.line, i_pkt.port, i_pkt.timestamp, e_point,
                                last_one);
`ifndef SYNTHESIS
            sums_current &= segment_grown(gaps_stepped, steps.gaps, steps.open, APPEND_W'(1));
`endif
          end
          if (!verdict.deliver && !verdict.hold) begin
            verdict.reason = DROP_NO_ROOM;
            verdict.kept   = 1'b0;
          end
          if (verdict.deliver || verdict.hold || extended) begin
            steps.high_mark = e_point;
            steps.source[BOUND_H] = CAND_W'(CAND_END);
            if (steps.open == '0) begin
              steps.frontier = e_point;
              steps.source[BOUND_E] = CAND_W'(CAND_END);
            end
          end

        end else begin

          // above the high mark, the range up to the packet is missing
          verdict.kept = 1'b1;
          verdict.kept_start = s_point;
          verdict.kept_end = e_point;
          verdict.gap_found = 1'b1;
          if (!wide && rec_ok) begin
            if (can_hold) begin
              verdict.hold = 1'b1;
              steps = add_step(steps, make_uop(GOP_OPEN, 1'b0, '0, i_rec, '0, ELEM_HELD,
                                               ELEM_W'(i_cell), '0), 1'b0);
              steps = open_gap(steps, i_rec, i_rec_tag, s_point, APPEND_W'(1), CAND_W'(CAND_S));
              steps.gaps[steps.open-1].sum_tag.held = 1'b1;
            end else begin
              // with no room the gap is opened over the dropped packet as well
              extended = 1'b1;
              steps =
                  add_step(steps, make_uop(GOP_OPEN, 1'b0, '0, i_rec, '0, ELEM_NONE, '0, '0), 1'b0);
              steps = open_gap(steps, i_rec, i_rec_tag, e_point, '0, CAND_W'(CAND_END));
            end
            take_rec = 1'b1;
          end else if (!wide && (steps.open != '0)) begin
            if (!can_hold) begin
              extended = 1'b1;
              steps = discard_last(steps, e_point, '0, CAND_W'(CAND_END));
            end else begin
              verdict.hold = 1'b1;
              steps = discard_last(steps, s_point, APPEND_W'(1), CAND_W'(CAND_S));
              steps.gaps[steps.open-1].sum_tag.held = 1'b1;
              steps = add_step(
                steps,
                make_uop(
                  GOP_APPEND,
                  1'b0,
                  steps.gaps[steps.open-1].record,
                  '0,
                  '0,
                  ELEM_HELD,
                  ELEM_W'(i_cell),
                  '0
                ),
                1'b0
              );
            end
          end else if ((steps.open == '0) && queue_empty_work) begin
            verdict.deliver = 1'b1;
            verdict.dlv_lost = 1'b1;
            verdict.lost_start = steps.high_mark;
          end else if (ctrl_left && can_hold) begin
            verdict.hold = 1'b1;
            take_ctrl = 1'b1;
            take_ctrl_second = start_queued;
`ifndef SYNTHESIS
            gaps_stepped = steps.gaps;
`endif
            steps = append_lost(steps, ctrl_lost, i_pkt.line, i_pkt.port, i_pkt.timestamp, s_point,
                                last_one);
            steps = append_elem(steps, steps.open, ELEM_HELD, ELEM_W'(i_cell), '0, 1'b0, last_two);
`ifndef SYNTHESIS
            sums_current &= segment_grown(gaps_stepped, steps.gaps, steps.open, APPEND_W'(2));
`endif
          end
          if (verdict.deliver || verdict.hold) begin
            if (steps.open == '0) begin
              steps.frontier = e_point;
              steps.source[BOUND_E] = CAND_W'(CAND_END);
            end
          end else begin
            verdict.reason = DROP_NO_ROOM;
            verdict.kept = 1'b0;
            verdict.gap_found = extended;
          end
          if (verdict.deliver || verdict.hold || extended) begin
            steps.high_mark = e_point;
            steps.source[BOUND_H] = CAND_W'(CAND_END);
          end
        end
      end
    end

    // events and snapshot packets take their list steps from their own unit
    if (is_quiesce || is_timer || is_reset || is_snapshot) begin
      steps = event_steps;
      take_ctrl = event_take_ctrl;
      take_ctrl_second = 1'b0;
      verdict.quiesce_direct = event_quiesce_direct;
    end
    if (is_snapshot) begin
      verdict.deliver = event_deliver;
      verdict.hold = event_hold;
      verdict.reason = event_reason;
      verdict.kept = event_deliver || event_hold;
      verdict.kept_start = first_seq;
      verdict.kept_end = end_seq;
    end
  end

  assign o_cell_take = verdict.hold;
  assign o_rec_take = take_rec;
  assign o_ctrl_take = take_ctrl;
  assign o_ctrl_second_take = take_ctrl_second;

  dfh_seq_result u_result (
      .i_valid       (i_valid),
      .i_packet      (is_packet),
      .i_pkt         (i_pkt),
      .i_prep        (prep),
      .i_steps       (steps),
      .i_view        (view),
      .i_verdict     (verdict),
      .i_reached     (reached),
      .i_start       (start),
      .i_start_queued(start_queued),
      .i_ctrl_valid  (i_ctrl_valid),
      .i_restart     (restart),
      .i_halt        (halt),
      .i_fresh       (fresh),
      .i_live        (live),
      .i_quiesce     (is_quiesce),
      .i_snapshot    (is_snapshot),
      .i_reset       (is_reset),
      .i_snap_active (event_snap_active),
      .i_snap_cover  (event_snap_cover),
      .i_cover_set   (event_cover_set),
      .i_first_hi    (first_hi_sel),
      .i_end_hi      (end_hi_sel),
      .i_first_seq   (first_seq),
      .i_lost_from   (lost_from),
      .i_lost_upto   (lost_upto),
      .i_start_seq   (start_seq),
      .i_run_segments(run_segments),
      .i_cell        (i_cell),
      .o_core        (o_core),
      .o_outcome     (o_outcome),
      .o_first_seq   (o_first_seq),
      .o_line_update (o_line_update),
      .o_status      (o_status),
      .o_dec_valid   (o_dec_valid),
      .o_dec         (o_dec),
      .o_dlv_valid   (o_dlv_valid),
      .o_dlv         (o_dlv),
      .o_cnt_valid   (o_cnt_valid),
      .o_cnt         (o_cnt),
      .o_halt        (o_halt),
      .o_gap         (o_gap)
  );

`ifndef SYNTHESIS
  // A sum taken from the row as read is right only while no earlier step of the decision
  // changed its gap. Every step that stores one is followed by a check that the segment grew
  // by exactly the elements that the step added to the gaps as stepped before it.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic segment_grown(
      input seq_gap_t [GAPS_PER_CHANNEL-1:0] stepped, input seq_gap_t [GAPS_PER_CHANNEL-1:0] grown,
      input logic [OPEN_GAPS_W-1:0] ahead, input logic [APPEND_W-1:0] added);
    // nothing is stored at the queue tail, or past the last gap of a row read before reset
    if ((ahead == '0) || (ahead > OPEN_GAPS_W'(GAPS_PER_CHANNEL))) begin
      return 1'b1;
    end
    return grown[ahead-1].segment == stepped[ahead-1].segment + added;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    a_sums_current : assert (sums_current);
  end
`endif

endmodule
