module dfh_seq_event
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic                   i_quiesce,
    input logic                   i_timer,
    input logic                   i_reset,
    // an event reads its record, argument, stamp and configuration fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t               i_pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    // an event reads the gaps, the frontier and the high mark of the row
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_core_t              i_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   i_queue_empty,
    input logic                   i_ctrl_valid,
    input logic      [CTRL_W-1:0] i_ctrl,

    output seq_gap_t    [GAPS_PER_CHANNEL-1:0]             o_gaps,
    output logic        [     OPEN_GAPS_W-1:0]             o_open,
    output logic        [           SEQ_W-1:0]             o_frontier,
    output logic        [        APPEND_W-1:0]             o_appends,
    output logic        [      NUM_BOUNDS-1:0][CAND_W-1:0] o_source,
    output gap_uop_t    [    GAP_CMD_UOPS-1:0]             o_uops,
    output logic        [    GAP_CMD_UOPS-1:0]             o_range,
    output logic        [ GAP_UOP_COUNT_W-1:0]             o_count,
    output gap_update_t [     GAP_UPDATES-1:0]             o_upd,
    output logic        [     GAP_UPDATES-1:0]             o_upd_valid,
    output logic                                           o_take_ctrl,
    output logic                                           o_quiesce_direct,
    output logic                                           o_markers,
    output logic                                           o_appended
);

  seq_gap_t    [GAPS_PER_CHANNEL-1:0]             gaps;
  logic        [     OPEN_GAPS_W-1:0]             open;
  logic        [           SEQ_W-1:0]             frontier_nxt;
  logic        [           SEQ_W-1:0]             high_nxt;
  logic        [        APPEND_W-1:0]             appends;
  logic        [      NUM_BOUNDS-1:0][CAND_W-1:0] source_nxt;
  gap_uop_t    [    GAP_CMD_UOPS-1:0]             uops;
  logic        [    GAP_CMD_UOPS-1:0]             uop_range;
  logic        [ GAP_UOP_COUNT_W-1:0]             uop_count;
  gap_update_t [     GAP_UPDATES-1:0]             upd;
  logic        [     GAP_UPDATES-1:0]             upd_valid;
  logic        [                 2:0]             upd_count;
  logic                                           take_ctrl;
  logic                                           quiesce_direct;
  logic                                           markers_made;
  logic                                           appended;
  logic                                           timer_match;
  logic        [                 1:0]             timer_gap;
  logic                                           timer_reason;

  always_comb begin
    gaps = i_view.gaps;
    open = i_view.open_gaps;
    frontier_nxt = i_view.frontier;
    high_nxt = i_view.high_mark;
    appends = i_view.appends;
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      source_nxt[bound] = CAND_W'(bound);
    end
    uops = '0;
    uop_range = '0;
    uop_count = '0;
    upd = '0;
    upd_valid = '0;
    upd_count = '0;
    take_ctrl = 1'b0;
    quiesce_direct = 1'b0;
    markers_made = 1'b0;
    appended = 1'b0;
    timer_match = 1'b0;
    timer_gap = '0;
    timer_reason = 1'b0;

    // quiesce or reset-state, every open gap leaves as a marker so that its record and
    // segment are returned, and a quiesce item follows
    if (i_quiesce || i_reset) begin
      for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
        if (OPEN_GAPS_W'(gap) < i_view.open_gaps) begin
          uops[uop_count] = make_uop(
            GOP_CLOSE,
            1'b1,
            '0,
            i_view.gaps[gap].record,
            '0,
            ELEM_GAP,
            ELEM_GAP_BASE + ELEM_W'(i_view.gaps[gap].record),
            make_record(
              ITEM_MARKER,
              1'b0,
              i_reset ? 8'(1 << FLAG_SESSION_END) : 8'(1 << FLAG_QUIESCE),
              i_pkt.line,
              i_pkt.port,
              i_pkt.timestamp,
              i_view.gaps[gap].start,
              i_view.gaps[gap].end_seq)
          );
          uop_range[uop_count] = 1'b1;
          uop_count = uop_count + 1'b1;
          appends = appends + 1'b1 + i_view.gaps[gap].segment;
          upd[upd_count[1:0]] = make_update(
            GUPD_CLOSE,
            i_view.gaps[gap].record,
            i_view.gaps[gap].tag,
            '0,
            i_view.gaps[gap].start,
            i_view.gaps[gap].end_seq
          );
          upd_valid[upd_count[1:0]] = 1'b1;
          upd_count = upd_count + 1'b1;
          appended = 1'b1;
          markers_made = 1'b1;
        end
      end
      // with no control element free the item goes direct and can pass queued elements
      if (i_reset) begin
        quiesce_direct = 1'b0;
      end else if ((i_queue_empty && (i_view.open_gaps == '0)) || !i_ctrl_valid) begin
        quiesce_direct = 1'b1;
      end else begin
        uops[uop_count] = make_uop(
          GOP_APPEND,
          1'b1,
          '0,
          '0,
          '0,
          ELEM_CTRL,
          ELEM_CTRL_BASE + ELEM_W'(i_ctrl),
          make_record(
            ITEM_QUIESCE, 1'b0, '0, i_pkt.line, i_pkt.port, i_pkt.timestamp, '0, '0)
        );
        uop_count = uop_count + 1'b1;
        appends = appends + 1'b1;
        appended = 1'b1;
        take_ctrl = 1'b1;
      end
      gaps = '0;
      open = '0;
      frontier_nxt = high_nxt;
      source_nxt[BOUND_E] = source_nxt[BOUND_H];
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
          timer_gap   = 2'(gap);
        end
      end
      if (timer_match) begin
        uops[0] = make_uop(
          GOP_CLOSE,
          timer_gap == '0,
          (timer_gap == '0) ? '0 : gaps[timer_gap-1].record,
          gaps[timer_gap].record,
          '0,
          ELEM_GAP,
          ELEM_GAP_BASE + ELEM_W'(gaps[timer_gap].record),
          make_record(
            ITEM_MARKER,
            1'b0,
            (expire_reason_e'(i_pkt.event_arg[9:8]) == EXPIRE_BOUND) ? 8'(1 << FLAG_GAP_BOUND) : 8'd0,
            i_pkt.line,
            i_pkt.port,
            i_pkt.timestamp,
            gaps[timer_gap].start,
            gaps[timer_gap].end_seq)
        );
        uop_range[0] = 1'b1;
        uop_count = 1;
        upd[0] = make_update(
          GUPD_CLOSE,
          gaps[timer_gap].record,
          gaps[timer_gap].tag,
          '0,
          gaps[timer_gap].start,
          gaps[timer_gap].end_seq
        );
        upd_valid[0] = 1'b1;
        markers_made = 1'b1;
        if (timer_gap == '0) begin
          appends  = appends + 1'b1 + gaps[0].segment;
          appended = 1'b1;
        end else begin
          gaps[timer_gap-1].segment = gaps[timer_gap-1].segment + 1'b1 + gaps[timer_gap].segment;
        end
        for (int gap = 0; gap < GAPS_PER_CHANNEL - 1; gap++) begin
          if (gap >= int'(timer_gap)) begin
            gaps[gap] = gaps[gap+1];
            source_nxt[BOUND_START+gap] = source_nxt[BOUND_START+gap+1];
            source_nxt[BOUND_END+gap] = source_nxt[BOUND_END+gap+1];
          end
        end
        gaps[GAPS_PER_CHANNEL-1] = '0;
        open = open - 1'b1;
        if (timer_gap == '0) begin
          if (open == '0) begin
            frontier_nxt = high_nxt;
            source_nxt[BOUND_E] = source_nxt[BOUND_H];
          end else begin
            frontier_nxt = gaps[0].start;
            source_nxt[BOUND_E] = source_nxt[BOUND_START];
          end
        end
      end
    end

  end

  assign o_gaps = gaps;
  assign o_open = open;
  assign o_frontier = frontier_nxt;
  assign o_appends = appends;
  assign o_source = source_nxt;
  assign o_uops = uops;
  assign o_range = uop_range;
  assign o_count = uop_count;
  assign o_upd = upd;
  assign o_upd_valid = upd_valid;
  assign o_take_ctrl = take_ctrl;
  assign o_quiesce_direct = quiesce_direct;
  assign o_markers = markers_made;
  assign o_appended = appended;

endmodule
