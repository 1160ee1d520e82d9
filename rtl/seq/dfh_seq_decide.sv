module dfh_seq_decide
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic         i_valid,
    // the packet is passed whole, and its last-applied field is used a stage earlier
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t     i_pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_prep_t    i_prep,
    input seq_core_t    i_base,
    input seq_core_t    i_ahead_core,
    input seq_outcome_t i_ahead_outcome,

    // offers
    input  logic                 i_cell_valid,
    input  logic [   CELL_W-1:0] i_cell,
    input  logic                 i_rec_valid,
    input  logic [GAP_REC_W-1:0] i_rec,
    input  logic [    TAG_W-1:0] i_rec_tag,
    input  logic                 i_ctrl_valid,
    input  logic [   CTRL_W-1:0] i_ctrl,
    output logic                 o_cell_take,
    output logic                 o_rec_take,
    output logic                 o_ctrl_take,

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

  logic                                            is_packet;
  logic                                            is_reset;
  logic                                            is_quiesce;
  logic                                            is_timer;
  logic                                            is_snapshot;
  seq_core_t                                       view;
  seq_cmp_t                                        view_e_cmp;
  seq_cmp_t                                        view_h_cmp;
  logic                                            id_current;
  logic                                            id_previous;
  logic                                            fresh;
  logic                                            queue_empty;
  logic                                            quota_ok;
  logic                                            room_ok;
  logic                                            view_relevant;
  logic                                            view_above_high;
  logic                                            view_end_above_high;
  logic         [GAPS_PER_CHANNEL-1:0]             overlap;
  logic                                            in_gap;
  logic         [                 1:0]             target;
  seq_fill_e                                       fill;

  // quiesce, timer and reset-state steps
  seq_gap_t     [GAPS_PER_CHANNEL-1:0]             event_gaps;
  logic         [     OPEN_GAPS_W-1:0]             event_open;
  logic         [           SEQ_W-1:0]             event_frontier;
  logic         [        APPEND_W-1:0]             event_appends;
  logic         [      NUM_BOUNDS-1:0][CAND_W-1:0] event_source;
  gap_uop_t     [    GAP_CMD_UOPS-1:0]             event_uops;
  logic         [    GAP_CMD_UOPS-1:0]             event_range;
  logic         [ GAP_UOP_COUNT_W-1:0]             event_count;
  gap_update_t  [     GAP_UPDATES-1:0]             event_upd;
  logic         [     GAP_UPDATES-1:0]             event_upd_valid;
  logic                                            event_take_ctrl;
  logic                                            event_quiesce_direct;
  logic                                            event_markers;
  logic                                            event_appended;
  logic         [           SEQ_W-1:0]             event_high;
  logic                                            event_deliver;
  logic                                            event_hold;
  drop_reason_e                                    event_reason;
  logic                                            event_snap_active;
  logic         [           SEQ_W-1:0]             event_snap_cover;
  logic                                            event_cover_set;
  logic         [      NUM_BOUNDS-1:0]             cover_le;
  logic         [      NUM_BOUNDS-1:0]             cover_lt;
  logic                                            cover_stale;

  // checks before sequencing
  logic                                            disabled;
  logic                                            reached;
  logic                                            line_drop;
  logic                                            live;
  logic                                            new_session;
  logic                                            current_match;
  logic                                            stale;
  logic                                            change;
  logic                                            halt;
  logic                                            restart;
  logic                                            start;
  logic                                            join_first;
  logic                                            start_queued;
  logic         [     OPEN_GAPS_W-1:0]             closed;

  // widening, where the frontier and the high mark use only part of their compare set
  /* verilator lint_off UNUSEDSIGNAL */
  seq_cmp_t                                        e_cmp;
  seq_cmp_t                                        h_cmp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         [          HALF_W-1:0]             frontier_hi;
  logic         [          HALF_W-1:0]             frontier_hi_inc;
  logic         [          HALF_W-1:0]             frontier_hi_dec;
  logic                                            hi_zero;
  logic                                            far;
  logic                                            forward;
  logic                                            carry_up;
  logic                                            carry_down;
  logic                                            end_up;
  logic                                            end_down;
  logic         [          HALF_W-1:0]             first_hi;
  logic         [          HALF_W-1:0]             end_hi;
  logic         [           SEQ_W-1:0]             first_seq;
  logic         [           SEQ_W-1:0]             end_seq;
  seq_hi_e                                         first_hi_sel;
  seq_hi_e                                         end_hi_sel;
  logic                                            relevant;
  logic                                            above_high;
  logic                                            end_above_high;
  logic         [           SEQ_W-1:0]             start_seq;

  // decision
  seq_gap_t     [GAPS_PER_CHANNEL-1:0]             gaps;
  logic         [     OPEN_GAPS_W-1:0]             open;
  logic         [           SEQ_W-1:0]             frontier_nxt;
  logic         [           SEQ_W-1:0]             high_nxt;
  logic         [        APPEND_W-1:0]             appends;
  logic         [      NUM_BOUNDS-1:0][CAND_W-1:0] source_nxt;
  gap_uop_t     [    GAP_CMD_UOPS-1:0]             uops;
  logic         [    GAP_CMD_UOPS-1:0]             uop_range;
  logic         [ GAP_UOP_COUNT_W-1:0]             uop_count;
  gap_update_t  [     GAP_UPDATES-1:0]             upd;
  logic         [     GAP_UPDATES-1:0]             upd_valid;
  logic         [                 2:0]             upd_count;
  logic                                            deliver;
  logic                                            hold;
  logic                                            marker_direct;
  logic                                            start_direct;
  logic                                            quiesce_direct;
  logic                                            dlv_lost;
  logic         [           SEQ_W-1:0]             lost_start;
  logic         [           SEQ_W-1:0]             marker_end;
  logic                                            kept;
  logic         [           SEQ_W-1:0]             kept_start;
  logic         [           SEQ_W-1:0]             kept_end;
  logic                                            take_cell;
  logic                                            take_rec;
  logic                                            take_ctrl;
  logic                                            gap_found;
  logic                                            extended;
  logic                                            appended;
  logic                                            markers_made;
  logic                                            can_hold;
  logic                                            rec_ok;
  logic                                            ctrl_left;
  logic                                            queue_empty_work;
  logic         [           SEQ_W-1:0]             s_point;
  logic         [           SEQ_W-1:0]             e_point;
  drop_reason_e                                    reason;

  assign is_packet = i_valid && (i_pkt.kind == EVENT_NONE);
  assign is_reset  = i_valid && (i_pkt.kind == EVENT_CHANNEL_RESET);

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
      .i_cover         (i_prep.cover_seq),
      .i_cover_stale   (cover_stale),
      .i_cover_le      (cover_le),
      .i_cover_lt      (cover_lt),
      .o_gaps          (event_gaps),
      .o_open          (event_open),
      .o_frontier      (event_frontier),
      .o_high          (event_high),
      .o_appends       (event_appends),
      .o_source        (event_source),
      .o_uops          (event_uops),
      .o_range         (event_range),
      .o_count         (event_count),
      .o_upd           (event_upd),
      .o_upd_valid     (event_upd_valid),
      .o_take_ctrl     (event_take_ctrl),
      .o_quiesce_direct(event_quiesce_direct),
      .o_markers       (event_markers),
      .o_appended      (event_appended),
      .o_deliver       (event_deliver),
      .o_hold          (event_hold),
      .o_reason        (event_reason),
      .o_snap_active   (event_snap_active),
      .o_snap_cover    (event_snap_cover),
      .o_cover_set     (event_cover_set)
  );

  dfh_seq_view u_view (
      .i_prep          (i_prep),
      .i_base          (i_base),
      .i_ahead_core    (i_ahead_core),
      .i_ahead_outcome (i_ahead_outcome),
      .o_view          (view),
      .o_e_cmp         (view_e_cmp),
      .o_h_cmp         (view_h_cmp),
      .o_id_current    (id_current),
      .o_id_previous   (id_previous),
      .o_fresh         (fresh),
      .o_queue_empty   (queue_empty),
      .o_quota_ok      (quota_ok),
      .o_room_ok       (room_ok),
      .o_relevant      (view_relevant),
      .o_above_high    (view_above_high),
      .o_end_above_high(view_end_above_high),
      .o_overlap       (overlap),
      .o_target        (target),
      .o_fill          (fill),
      .o_cover_le      (cover_le),
      .o_cover_lt      (cover_lt),
      .o_cover_stale   (cover_stale)
  );

  assign in_gap   = (overlap != '0) && !i_pkt.heartbeat;
  assign can_hold = i_cell_valid && quota_ok && room_ok;

  // checks before sequencing
  always_comb begin
    disabled = !i_pkt.cfg.enable || view.halted;
    reached = is_packet && i_pkt.hit && !disabled && !i_pkt.malformed;

    live = (i_pkt.line != LINE_SNAPSHOT);
    is_snapshot = reached && !live && (i_pkt.cfg.recovery_mode == RECOVERY_SNAPSHOT);

    case (i_pkt.line)
      LINE_SNAPSHOT: line_drop = (i_pkt.cfg.recovery_mode != RECOVERY_SNAPSHOT);
      LINE_B: begin
        line_drop = (i_pkt.cfg.arb_mode == ARB_SINGLE_LINE) ||
            ((i_pkt.cfg.arb_mode == ARB_A_PRIMARY) && fresh && !in_gap);
      end
      default: line_drop = 1'b0;
    endcase

    new_session = !view.session_valid;
    current_match = view.session_valid && id_current;
    stale = view.session_valid && !current_match && view.previous_valid && id_previous;
    change = view.session_valid && !current_match && !stale;
    halt = reached && live && !line_drop && change && i_pkt.cfg.halt_on_session;
    restart = change && !i_pkt.cfg.halt_on_session;
    start = reached && live && !line_drop && (new_session || restart);
    join_first = start && i_pkt.cfg.join_on_first;

    closed = restart ? view.open_gaps : '0;
    start_queued = start && !(queue_empty && (closed == '0));
  end

  // widen against the frontier this packet meets
  always_comb begin
    if (start) begin
      e_cmp = i_prep.cmp[CAND_OWN];
      h_cmp = i_prep.cmp[CAND_OWN];
      frontier_hi = '0;
    end else begin
      e_cmp = view_e_cmp;
      h_cmp = view_h_cmp;
      frontier_hi = view.frontier[SEQ_W-1:HALF_W];
    end
    hi_zero = start || e_cmp.bound_hi_zero;
    far = i_prep.narrow && e_cmp.clamp && hi_zero;
    forward = e_cmp.forward || far;

    carry_up = e_cmp.forward && e_cmp.wrap_up;
    carry_down = !forward && e_cmp.wrap_down;
    end_up = carry_up || (!carry_down && i_prep.end_wrap);
    end_down = carry_down && !i_prep.end_wrap;

    frontier_hi_inc = frontier_hi + 1'b1;
    frontier_hi_dec = frontier_hi - 1'b1;
    first_hi = carry_up ? frontier_hi_inc : (carry_down ? frontier_hi_dec : frontier_hi);
    end_hi = end_up ? frontier_hi_inc : (end_down ? frontier_hi_dec : frontier_hi);

    // without a session a sequence is taken as it is
    if (join_first || !i_prep.narrow || (!view.session_valid && !start)) begin
      first_seq = i_pkt.seq;
      end_seq = i_prep.end_seq;
      first_hi_sel = HI_ZERO;
      end_hi_sel = i_prep.end_seq[HALF_W] ? HI_ONE : HI_ZERO;
    end else begin
      first_seq = {first_hi, i_pkt.seq[HALF_W-1:0]};
      end_seq   = {end_hi, i_prep.end_seq[HALF_W-1:0]};
      if (start) begin
        first_hi_sel = carry_up ? HI_ONE : HI_ZERO;
        end_hi_sel   = end_up ? HI_ONE : HI_ZERO;
      end else begin
        first_hi_sel = carry_up ? HI_INC : (carry_down ? HI_DEC : HI_SAME);
        end_hi_sel   = end_up ? HI_INC : (end_down ? HI_DEC : HI_SAME);
      end
    end

    if (join_first) begin
      start_seq = i_pkt.seq;
      relevant = !i_pkt.heartbeat;
      above_high = 1'b0;
      end_above_high = !i_pkt.heartbeat;
    end else if (start) begin
      start_seq = SEQ_W'(i_pkt.cfg.first_seq);
      relevant = !e_cmp.duplicate || far;
      above_high = h_cmp.forward || far;
      end_above_high = !h_cmp.duplicate || far;
    end else begin
      start_seq = SEQ_W'(i_pkt.cfg.first_seq);
      relevant = view_relevant;
      above_high = view_above_high;
      end_above_high = view_end_above_high;
    end
  end

  // decision and the list steps it takes
  always_comb begin
    gaps = view.gaps;
    open = view.open_gaps;
    frontier_nxt = view.frontier;
    high_nxt = view.high_mark;
    appends = view.appends;
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      source_nxt[bound] = CAND_W'(bound);
    end
    uops = '0;
    uop_range = '0;
    uop_count = '0;
    upd = '0;
    upd_valid = '0;
    upd_count = '0;
    deliver = 1'b0;
    hold = 1'b0;
    marker_direct = 1'b0;
    start_direct = 1'b0;
    quiesce_direct = 1'b0;
    dlv_lost = 1'b0;
    lost_start = '0;
    marker_end = '0;
    kept = 1'b0;
    kept_start = '0;
    kept_end = '0;
    take_cell = 1'b0;
    take_rec = 1'b0;
    take_ctrl = 1'b0;
    gap_found = 1'b0;
    extended = 1'b0;
    appended = 1'b0;
    markers_made = 1'b0;
    reason = DROP_NONE;
    s_point = first_seq;
    e_point = end_seq;

    queue_empty_work = queue_empty && !start_queued;
    ctrl_left = i_ctrl_valid && !start_queued;
    rec_ok = i_rec_valid && (start ? (closed < MAX_OPEN) : (view.open_gaps < MAX_OPEN));

    if (is_packet) begin
      if (!i_pkt.hit) begin
        reason = DROP_LOOKUP_MISS;
      end else if (disabled) begin
        reason = DROP_DISABLED;
      end else if (i_pkt.malformed) begin
        reason = DROP_MALFORMED;
      end else if (line_drop) begin
        reason = DROP_LINE_POLICY;
      end else if (!live) begin
        // snapshot packets take their steps from the event unit
        reason = DROP_NONE;
      end else if (stale) begin
        reason = DROP_STALE_SESSION;
      end else if (halt) begin
        reason = DROP_DISABLED;
      end else if (start_queued && !i_ctrl_valid) begin
        // a session start behind queued elements needs a control element
        reason = DROP_NO_ROOM;
      end else begin

        // session start, the old gaps leave as markers first
        if (start) begin
          for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
            if (OPEN_GAPS_W'(gap) < closed) begin
              uops[uop_count] = make_uop(
                GOP_CLOSE,
                1'b1,
                '0,
                view.gaps[gap].record,
                '0,
                ELEM_GAP,
                ELEM_GAP_BASE + ELEM_W'(view.gaps[gap].record),
                make_record(
                  ITEM_MARKER,
                  1'b0,
                  8'(1 << FLAG_SESSION_END),
                  i_pkt.line,
                  i_pkt.port,
                  i_pkt.timestamp,
                  view.gaps[gap].start,
                  view.gaps[gap].end_seq)
              );
              uop_range[uop_count] = 1'b1;
              uop_count = uop_count + 1'b1;
              appends = appends + 1'b1 + view.gaps[gap].segment;
              upd[upd_count[1:0]] = make_update(
                GUPD_CLOSE,
                view.gaps[gap].record,
                view.gaps[gap].tag,
                '0,
                view.gaps[gap].start,
                view.gaps[gap].end_seq
              );
              upd_valid[upd_count[1:0]] = 1'b1;
              upd_count = upd_count + 1'b1;
              appended = 1'b1;
              markers_made = 1'b1;
            end
          end
          if (start_queued) begin
            uops[uop_count] = make_uop(
              GOP_APPEND,
              1'b1,
              '0,
              '0,
              '0,
              ELEM_CTRL,
              ELEM_CTRL_BASE + ELEM_W'(i_ctrl),
              make_record(
                ITEM_MARKER,
                1'b1,
                '0,
                i_pkt.line,
                i_pkt.port,
                i_pkt.timestamp,
                start_seq,
                start_seq)
            );
            uop_range[uop_count] = 1'b1;
            uop_count = uop_count + 1'b1;
            appends = appends + 1'b1;
            appended = 1'b1;
            take_ctrl = 1'b1;
          end else begin
            start_direct = 1'b1;
          end
          gaps = '0;
          open = '0;
          frontier_nxt = start_seq;
          high_nxt = start_seq;
          source_nxt[BOUND_E] = CAND_W'(join_first ? CAND_S : CAND_FIRST);
          source_nxt[BOUND_H] = source_nxt[BOUND_E];
        end

        if (i_pkt.heartbeat) begin

          // heartbeat, a missing range up to its next expected sequence
          if (above_high) begin
            gap_found = 1'b1;
            if (!h_cmp.wide && rec_ok) begin
              uops[uop_count] = make_uop(GOP_OPEN, 1'b0, '0, i_rec, '0, ELEM_NONE, '0, '0);
              uop_count = uop_count + 1'b1;
              gaps[open] = '{
                  record: i_rec,
                  tag: i_rec_tag,
                  start: high_nxt,
                  end_seq: s_point,
                  segment: '0,
                  waiting: 1'b0
              };
              source_nxt[BOUND_START+int'(open)] = source_nxt[BOUND_H];
              source_nxt[BOUND_END+int'(open)] = CAND_W'(CAND_S);
              upd[upd_count[1:0]] = make_update(GUPD_OPEN, i_rec, i_rec_tag, '0, high_nxt, s_point);
              upd_valid[upd_count[1:0]] = 1'b1;
              upd_count = upd_count + 1'b1;
              open = open + 1'b1;
              take_rec = 1'b1;
              high_nxt = s_point;
              source_nxt[BOUND_H] = CAND_W'(CAND_S);
            end else if (!h_cmp.wide && (open != '0)) begin
              uops[uop_count] =
                  make_uop(GOP_DISCARD, 1'b0, '0, gaps[open-1].record, '0, ELEM_NONE, '0, '0);
              uop_count = uop_count + 1'b1;
              gaps[open-1].end_seq = s_point;
              gaps[open-1].segment = '0;
              source_nxt[BOUND_END+int'(open)-1] = CAND_W'(CAND_S);
              upd[upd_count[1:0]] = make_update(GUPD_CHANGE, gaps[open-1].record, gaps[open-1].tag,
                                                '0, gaps[open-1].start, s_point);
              upd_valid[upd_count[1:0]] = 1'b1;
              upd_count = upd_count + 1'b1;
              high_nxt = s_point;
              source_nxt[BOUND_H] = CAND_W'(CAND_S);
            end else if ((open == '0) && queue_empty_work) begin
              marker_direct = 1'b1;
              lost_start = high_nxt;
              marker_end = s_point;
              frontier_nxt = s_point;
              high_nxt = s_point;
              source_nxt[BOUND_E] = CAND_W'(CAND_S);
              source_nxt[BOUND_H] = CAND_W'(CAND_S);
            end else if (ctrl_left) begin
              uops[uop_count] = make_uop(
                GOP_APPEND,
                open == '0,
                (open == '0) ? '0 : gaps[open-1].record,
                '0,
                '0,
                ELEM_CTRL,
                ELEM_CTRL_BASE + ELEM_W'(i_ctrl),
                make_record(
                  ITEM_MARKER, 1'b0, '0, i_pkt.line, i_pkt.port, i_pkt.timestamp, high_nxt, s_point)
              );
              uop_range[uop_count] = 1'b1;
              uop_count = uop_count + 1'b1;
              take_ctrl = 1'b1;
              if (open == '0) begin
                appends = appends + 1'b1;
                appended = 1'b1;
                frontier_nxt = s_point;
                source_nxt[BOUND_E] = CAND_W'(CAND_S);
              end else begin
                gaps[open-1].segment = gaps[open-1].segment + 1'b1;
              end
              high_nxt = s_point;
              source_nxt[BOUND_H] = CAND_W'(CAND_S);
            end else begin
              gap_found = 1'b0;
            end
          end

        end else if (!relevant || (!(start ? 1'b0 : (overlap != '0)) && !end_above_high)) begin
          reason = DROP_DUPLICATE;

        end else if (!start && (overlap != '0)) begin

          // inside an open gap
          kept = 1'b1;
          kept_start = ((fill == FILL_CLOSE) || (fill == FILL_FRONT)) ? gaps[target].start :
              s_point;
          kept_end = ((fill == FILL_CLOSE) || (fill == FILL_BACK)) ? gaps[target].end_seq : e_point;
          if ((target == '0) && ((fill == FILL_CLOSE) || (fill == FILL_FRONT)) && queue_empty_work)
          begin
            deliver = 1'b1;
            if (fill == FILL_CLOSE) begin
              uops[uop_count] = make_uop(GOP_CLOSE, 1'b1, '0, gaps[0].record, '0, ELEM_NONE, '0, '0);
              uop_count = uop_count + 1'b1;
              appends = appends + gaps[0].segment;
              appended = (gaps[0].segment != '0);
            end
          end else if (!can_hold || ((fill == FILL_SPLIT) && !rec_ok)) begin
            reason = DROP_NO_ROOM;
            kept   = 1'b0;
          end else begin
            hold = 1'b1;
            case (fill)
              FILL_CLOSE: begin
                uops[uop_count] = make_uop(
                  GOP_CLOSE,
                  target == '0,
                  (target == '0) ? '0 : gaps[target-1].record,
                  gaps[target].record,
                  '0,
                  ELEM_HELD,
                  ELEM_W'(i_cell),
                  '0
                );
                if (target == '0) begin
                  appends  = appends + 1'b1 + gaps[0].segment;
                  appended = 1'b1;
                end else begin
                  gaps[target-1].segment = gaps[target-1].segment + 1'b1 + gaps[target].segment;
                end
              end
              FILL_FRONT: begin
                uops[uop_count] = make_uop(
                  GOP_APPEND,
                  target == '0,
                  (target == '0) ? '0 : gaps[target-1].record,
                  '0,
                  '0,
                  ELEM_HELD,
                  ELEM_W'(i_cell),
                  '0
                );
                if (target == '0) begin
                  appends  = appends + 1'b1;
                  appended = 1'b1;
                end else begin
                  gaps[target-1].segment = gaps[target-1].segment + 1'b1;
                end
              end
              FILL_BACK: begin
                uops[uop_count] = make_uop(GOP_PREPEND, 1'b0, '0, gaps[target].record, '0,
                                           ELEM_HELD, ELEM_W'(i_cell), '0);
                gaps[target].segment = gaps[target].segment + 1'b1;
              end
              default: begin
                uops[uop_count] = make_uop(GOP_SPLIT, 1'b0, '0, gaps[target].record, i_rec,
                                           ELEM_HELD, ELEM_W'(i_cell), '0);
                take_rec = 1'b1;
              end
            endcase
            uop_count = uop_count + 1'b1;
          end

          // the gap's new bounds
          if (deliver || hold) begin
            case (fill)
              FILL_CLOSE: begin
                upd[upd_count[1:0]] = make_update(
                  GUPD_CLOSE,
                  gaps[target].record,
                  gaps[target].tag,
                  '0,
                  gaps[target].start,
                  gaps[target].end_seq
                );
                for (int gap = 0; gap < GAPS_PER_CHANNEL - 1; gap++) begin
                  if (gap >= int'(target)) begin
                    gaps[gap] = gaps[gap+1];
                    source_nxt[BOUND_START+gap] = source_nxt[BOUND_START+gap+1];
                    source_nxt[BOUND_END+gap] = source_nxt[BOUND_END+gap+1];
                  end
                end
                gaps[GAPS_PER_CHANNEL-1] = '0;
                open = open - 1'b1;
                if (target == '0) begin
                  if (open == '0) begin
                    frontier_nxt = high_nxt;
                    source_nxt[BOUND_E] = source_nxt[BOUND_H];
                  end else begin
                    frontier_nxt = gaps[0].start;
                    source_nxt[BOUND_E] = source_nxt[BOUND_START];
                  end
                end
              end
              FILL_FRONT: begin
                gaps[target].start = e_point;
                source_nxt[BOUND_START+int'(target)] = CAND_W'(CAND_END);
                upd[upd_count[1:0]] = make_update(
                  GUPD_CHANGE,
                  gaps[target].record,
                  gaps[target].tag,
                  '0,
                  e_point,
                  gaps[target].end_seq
                );
                if (target == '0) begin
                  frontier_nxt = e_point;
                  source_nxt[BOUND_E] = CAND_W'(CAND_END);
                end
              end
              FILL_BACK: begin
                gaps[target].end_seq = s_point;
                source_nxt[BOUND_END+int'(target)] = CAND_W'(CAND_S);
                upd[upd_count[1:0]] = make_update(
                  GUPD_CHANGE,
                  gaps[target].record,
                  gaps[target].tag,
                  '0,
                  gaps[target].start,
                  s_point
                );
              end
              default: begin
                upd[upd_count[1:0]] = make_update(
                  GUPD_CHANGE,
                  gaps[target].record,
                  gaps[target].tag,
                  '0,
                  gaps[target].start,
                  s_point
                );
                upd_valid[upd_count[1:0]] = 1'b1;
                upd_count = upd_count + 1'b1;
                upd[upd_count[1:0]] = make_update(GUPD_SPLIT, i_rec, i_rec_tag, gaps[target].record,
                                                  e_point, gaps[target].end_seq);
                for (int gap = GAPS_PER_CHANNEL - 1; gap > 0; gap--) begin
                  if (gap > int'(target) + 1) begin
                    gaps[gap] = gaps[gap-1];
                    source_nxt[BOUND_START+gap] = source_nxt[BOUND_START+gap-1];
                    source_nxt[BOUND_END+gap] = source_nxt[BOUND_END+gap-1];
                  end
                end
                gaps[target+1] = '{
                    record: i_rec,
                    tag: i_rec_tag,
                    start: e_point,
                    end_seq: gaps[target].end_seq,
                    segment: gaps[target].segment,
                    waiting: gaps[target].waiting
                };
                source_nxt[BOUND_START+int'(target)+1] = CAND_W'(CAND_END);
                source_nxt[BOUND_END+int'(target)+1] = source_nxt[BOUND_END+int'(target)];
                gaps[target].end_seq = s_point;
                gaps[target].segment = 1;
                source_nxt[BOUND_END+int'(target)] = CAND_W'(CAND_S);
                open = open + 1'b1;
              end
            endcase
            upd_valid[upd_count[1:0]] = 1'b1;
            upd_count = upd_count + 1'b1;
          end

        end else if (!above_high) begin

          // from the high mark on, at the frontier or behind the last held segment
          kept = 1'b1;
          kept_start = high_nxt;
          kept_end = e_point;
          if ((open == '0) && queue_empty_work) begin
            deliver = 1'b1;
          end else if (!can_hold) begin
            reason = DROP_NO_ROOM;
            kept   = 1'b0;
          end else begin
            hold = 1'b1;
            uops[uop_count] = make_uop(
              GOP_APPEND,
              open == '0,
              (open == '0) ? '0 : gaps[open-1].record,
              '0,
              '0,
              ELEM_HELD,
              ELEM_W'(i_cell),
              '0
            );
            uop_count = uop_count + 1'b1;
            if (open == '0) begin
              appends  = appends + 1'b1;
              appended = 1'b1;
            end else begin
              gaps[open-1].segment = gaps[open-1].segment + 1'b1;
            end
          end
          if (deliver || hold) begin
            high_nxt = e_point;
            source_nxt[BOUND_H] = CAND_W'(CAND_END);
            if (open == '0) begin
              frontier_nxt = e_point;
              source_nxt[BOUND_E] = CAND_W'(CAND_END);
            end
          end

        end else begin

          // above the high mark, the range up to the packet is missing
          kept = 1'b1;
          kept_start = s_point;
          kept_end = e_point;
          gap_found = 1'b1;
          if (!h_cmp.wide && rec_ok) begin
            if (can_hold) begin
              hold = 1'b1;
              uops[uop_count] =
                  make_uop(GOP_OPEN, 1'b0, '0, i_rec, '0, ELEM_HELD, ELEM_W'(i_cell), '0);
              uop_count = uop_count + 1'b1;
              gaps[open] = '{
                  record: i_rec,
                  tag: i_rec_tag,
                  start: high_nxt,
                  end_seq: s_point,
                  segment: 1,
                  waiting: 1'b0
              };
              source_nxt[BOUND_START+int'(open)] = source_nxt[BOUND_H];
              source_nxt[BOUND_END+int'(open)] = CAND_W'(CAND_S);
              upd[upd_count[1:0]] = make_update(GUPD_OPEN, i_rec, i_rec_tag, '0, high_nxt, s_point);
              upd_valid[upd_count[1:0]] = 1'b1;
              upd_count = upd_count + 1'b1;
              open = open + 1'b1;
              take_rec = 1'b1;
            end else begin
              // with no room the gap is opened over the dropped packet as well
              extended = 1'b1;
              uops[uop_count] = make_uop(GOP_OPEN, 1'b0, '0, i_rec, '0, ELEM_NONE, '0, '0);
              uop_count = uop_count + 1'b1;
              gaps[open] = '{
                  record: i_rec,
                  tag: i_rec_tag,
                  start: high_nxt,
                  end_seq: e_point,
                  segment: '0,
                  waiting: 1'b0
              };
              source_nxt[BOUND_START+int'(open)] = source_nxt[BOUND_H];
              source_nxt[BOUND_END+int'(open)] = CAND_W'(CAND_END);
              upd[upd_count[1:0]] = make_update(GUPD_OPEN, i_rec, i_rec_tag, '0, high_nxt, e_point);
              upd_valid[upd_count[1:0]] = 1'b1;
              upd_count = upd_count + 1'b1;
              open = open + 1'b1;
              take_rec = 1'b1;
            end
          end else if (!h_cmp.wide && (open != '0)) begin
            if (!can_hold) begin
              extended = 1'b1;
              uops[uop_count] =
                  make_uop(GOP_DISCARD, 1'b0, '0, gaps[open-1].record, '0, ELEM_NONE, '0, '0);
              uop_count = uop_count + 1'b1;
              gaps[open-1].end_seq = e_point;
              gaps[open-1].segment = '0;
              source_nxt[BOUND_END+int'(open)-1] = CAND_W'(CAND_END);
              upd[upd_count[1:0]] = make_update(GUPD_CHANGE, gaps[open-1].record, gaps[open-1].tag,
                                                '0, gaps[open-1].start, e_point);
              upd_valid[upd_count[1:0]] = 1'b1;
              upd_count = upd_count + 1'b1;
            end else begin
              hold = 1'b1;
              uops[uop_count] =
                  make_uop(GOP_DISCARD, 1'b0, '0, gaps[open-1].record, '0, ELEM_NONE, '0, '0);
              uops[uop_count+1] = make_uop(GOP_APPEND, 1'b0, gaps[open-1].record, '0, '0, ELEM_HELD,
                                           ELEM_W'(i_cell), '0);
              uop_count = uop_count + 2'd2;
              gaps[open-1].end_seq = s_point;
              gaps[open-1].segment = 1;
              source_nxt[BOUND_END+int'(open)-1] = CAND_W'(CAND_S);
              upd[upd_count[1:0]] = make_update(GUPD_CHANGE, gaps[open-1].record, gaps[open-1].tag,
                                                '0, gaps[open-1].start, s_point);
              upd_valid[upd_count[1:0]] = 1'b1;
              upd_count = upd_count + 1'b1;
            end
          end else if ((open == '0) && queue_empty_work) begin
            deliver = 1'b1;
            dlv_lost = 1'b1;
            lost_start = high_nxt;
          end else if (ctrl_left && can_hold) begin
            hold = 1'b1;
            take_ctrl = 1'b1;
            uops[uop_count] = make_uop(
              GOP_APPEND,
              open == '0,
              (open == '0) ? '0 : gaps[open-1].record,
              '0,
              '0,
              ELEM_CTRL,
              ELEM_CTRL_BASE + ELEM_W'(i_ctrl),
              make_record(
                ITEM_MARKER, 1'b0, '0, i_pkt.line, i_pkt.port, i_pkt.timestamp, high_nxt, s_point)
            );
            uop_range[uop_count] = 1'b1;
            uops[uop_count+1] = make_uop(
              GOP_APPEND,
              open == '0,
              (open == '0) ? '0 : gaps[open-1].record,
              '0,
              '0,
              ELEM_HELD,
              ELEM_W'(i_cell),
              '0
            );
            uop_count = uop_count + 2'd2;
            if (open == '0) begin
              appends  = appends + APPEND_W'(2);
              appended = 1'b1;
            end else begin
              gaps[open-1].segment = gaps[open-1].segment + APPEND_W'(2);
            end
          end
          if (deliver || hold) begin
            if (open == '0) begin
              frontier_nxt = e_point;
              source_nxt[BOUND_E] = CAND_W'(CAND_END);
            end
          end else begin
            reason = DROP_NO_ROOM;
            kept = 1'b0;
            gap_found = extended;
          end
          if (deliver || hold || extended) begin
            high_nxt = e_point;
            source_nxt[BOUND_H] = CAND_W'(CAND_END);
          end
        end
      end
    end

    // events and snapshot packets take their list steps from their own unit
    if (is_quiesce || is_timer || is_reset || is_snapshot) begin
      gaps = event_gaps;
      open = event_open;
      frontier_nxt = event_frontier;
      high_nxt = event_high;
      appends = event_appends;
      source_nxt = event_source;
      uops = event_uops;
      uop_range = event_range;
      uop_count = event_count;
      upd = event_upd;
      upd_valid = event_upd_valid;
      take_ctrl = event_take_ctrl;
      quiesce_direct = event_quiesce_direct;
      markers_made = event_markers;
      appended = event_appended;
    end
    if (is_snapshot) begin
      deliver = event_deliver;
      hold = event_hold;
      reason = event_reason;
      kept = event_deliver || event_hold;
      kept_start = first_seq;
      kept_end = end_seq;
    end

    take_cell = hold;
  end

  assign o_cell_take = take_cell;
  assign o_rec_take  = take_rec;
  assign o_ctrl_take = take_ctrl;

  // next state row
  always_comb begin
    o_core = view;
    o_outcome = '0;

    if (reached) begin
      if (i_pkt.line == LINE_A) begin
        o_core.last_a_ns = i_pkt.timestamp;
        o_core.a_seen = 1'b1;
        o_core.a_stale = 1'b0;
        o_outcome.line_a_update = 1'b1;
      end else if (i_pkt.line == LINE_B) begin
        o_core.last_b_ns = i_pkt.timestamp;
        o_core.b_seen = 1'b1;
        o_core.a_stale = !fresh;
      end
    end

    if (start && !(start_queued && !i_ctrl_valid)) begin
      o_core.session_valid = 1'b1;
      o_core.current_id = i_pkt.session_id;
      o_outcome.session_change = 1'b1;
      if (restart) begin
        o_core.previous_valid = 1'b1;
        o_core.previous_id = view.current_id;
        o_outcome.restart = 1'b1;
      end
    end

    if (halt) begin
      o_core.halted = 1'b1;
    end

    if (o_outcome.session_change) begin
      o_core.snap_active = 1'b0;
    end
    if (is_quiesce || is_snapshot) begin
      o_core.snap_active = event_snap_active;
      o_core.snap_cover  = event_snap_cover;
    end

    o_core.frontier = frontier_nxt;
    o_core.high_mark = high_nxt;
    o_core.open_gaps = open;
    o_core.gaps = gaps;
    o_core.appends = appends;
    o_core.reserved = hold ? view.reserved + CELL_COUNT_W'(i_prep.need) : view.reserved;

    o_outcome.source = source_nxt;
    o_outcome.narrow = i_prep.narrow;
    o_outcome.first_hi = first_hi_sel;
    o_outcome.end_hi = end_hi_sel;
    o_outcome.appended = appended;
    o_outcome.held = hold;
    o_outcome.cover_set = is_snapshot && event_cover_set;

    // the list counts stay, because the lists themselves outlive the reset
    if (is_reset) begin
      o_core = '0;
      o_core.reserved = view.reserved;
      o_core.appends = appends;
      o_outcome = '0;
      o_outcome.appended = appended;
      for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
        o_outcome.source[bound] = CAND_W'(bound);
      end
    end

    if (!i_valid) begin
      o_outcome.held = 1'b0;
      o_outcome.appended = 1'b0;
    end
  end

  assign o_first_seq = first_seq;
  assign o_line_update = reached && ((i_pkt.line == LINE_A) || (i_pkt.line == LINE_B));
  assign o_status = i_valid && (i_pkt.kind == EVENT_STATUS_READ);
  assign o_halt = halt;

  // port decision
  assign o_dec_valid = is_packet;
  always_comb begin
    o_dec.port = i_pkt.port;
    o_dec.tag = i_pkt.tag;
    o_dec.action = deliver ? ACTION_DELIVER : (hold ? ACTION_HOLD : ACTION_DROP);
    o_dec.reason = reason;
  end

  // delivery-order entry, lengths are taken in the output stage
  always_comb begin
    o_dlv = '0;
    o_dlv.channel = i_pkt.channel;
    o_dlv.class_id = i_pkt.cfg.class_id;
    o_dlv.dest_stream = i_pkt.cfg.dest_stream;
    o_dlv.dest_ring = i_pkt.cfg.dest_ring;
    o_dlv.ring = i_pkt.cfg.ring;
    o_dlv_valid = 1'b0;

    if (quiesce_direct) begin
      o_dlv_valid = 1'b1;
      o_dlv.kind  = ITEM_QUIESCE;
    end else if (is_packet && (deliver || marker_direct || start_direct)) begin
      o_dlv_valid = 1'b1;
      o_dlv.port = i_pkt.port;
      o_dlv.tag = i_pkt.tag;
      o_dlv.line = i_pkt.line;
      o_dlv.session_start = start_direct;
      o_dlv.timestamp = i_pkt.timestamp;
      if (deliver) begin
        o_dlv.kind = ITEM_PACKET;
        o_dlv.flags[FLAG_RECOVERED] = (i_pkt.line == LINE_RETRANS);
        o_dlv.flags[FLAG_SNAPSHOT] = !live;
        o_dlv.lost_before = lost_start;
        o_dlv.seq = kept_start;
        o_dlv.payload_len = i_pkt.payload_len;
        o_dlv.framing = i_pkt.framing;
      end else if (marker_direct) begin
        o_dlv.kind  = ITEM_MARKER;
        o_dlv.seq   = lost_start;
        o_dlv.count = marker_end;
      end else begin
        o_dlv.kind  = ITEM_MARKER;
        o_dlv.seq   = start_seq;
        o_dlv.count = start_seq;
      end
    end
  end

  // list command, hold entry and gap updates
  always_comb begin
    o_gap = '0;
    o_gap.cmd_valid = (uop_count != '0);
    o_gap.cmd.channel = i_pkt.channel;
    o_gap.cmd.class_id = i_pkt.cfg.class_id;
    o_gap.cmd.dest_stream = i_pkt.cfg.dest_stream;
    o_gap.cmd.dest_ring = i_pkt.cfg.dest_ring;
    o_gap.cmd.ring = i_pkt.cfg.ring;
    o_gap.cmd.cells = hold ? CELL_COUNT_W'(i_prep.need) : '0;
    o_gap.cmd.uop_count = uop_count;
    o_gap.cmd.uops = uops;
    o_gap.cmd_range = uop_range;

    o_gap.hold_valid = hold;
    o_gap.hold.port = i_pkt.port;
    o_gap.hold.tag = i_pkt.tag;
    o_gap.hold.first_cell = i_cell;
    o_gap.hold.cells = i_prep.need;
    o_gap.hold.header.channel = i_pkt.channel;
    o_gap.hold.header.line = i_pkt.line;
    o_gap.hold.header.port = i_pkt.port;
    o_gap.hold.header.flags[FLAG_RECOVERED] = (i_pkt.line == LINE_RETRANS);
    o_gap.hold.header.flags[FLAG_SNAPSHOT] = !live;
    o_gap.hold.header.seq = kept_start;
    o_gap.hold.header.timestamp = i_pkt.timestamp;
    o_gap.hold.header.payload_len = i_pkt.payload_len;
    o_gap.hold.header.framing = i_pkt.framing;

    o_gap.upd_valid = upd_valid;
    for (int index = 0; index < GAP_UPDATES; index++) begin
      o_gap.upd[index] = upd[index];
      o_gap.upd[index].channel = i_pkt.channel;
      o_gap.upd[index].session_id = o_core.current_id;
      o_gap.upd[index].cfg = i_pkt.cfg;
    end

    o_gap.dlv_lost   = dlv_lost;
    o_gap.kept_valid = kept && (deliver || hold);
    o_gap.kept_start = kept_start;
    o_gap.kept_end   = kept_end;
    o_gap.first_seq  = first_seq;
  end

  // counter row update, lost and recovered counts are added in the output stage
  always_comb begin
    o_cnt_valid = reached || markers_made;
    o_cnt = '0;
    o_cnt.channel = i_pkt.channel;
    o_cnt.packet = reached;
    o_cnt.line = i_pkt.line;
    o_cnt.duplicate = (reason == DROP_DUPLICATE);
    o_cnt.gap = gap_found;
  end

endmodule
