module dfh_seq_result
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic         i_valid,
    input logic         i_packet,
    // the packet and its compares are read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t     i_pkt,
    input seq_prep_t    i_prep,
    input seq_steps_t   i_steps,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_core_t    i_view,
    input seq_verdict_t i_verdict,

    // checks, events and widening
    input logic                           i_reached,
    input logic                           i_start,
    input logic                           i_start_queued,
    input logic                           i_ctrl_valid,
    input logic                           i_restart,
    input logic                           i_halt,
    input logic                           i_fresh,
    input logic                           i_live,
    input logic                           i_quiesce,
    input logic                           i_snapshot,
    input logic                           i_reset,
    input logic                           i_snap_active,
    input logic    [           SEQ_W-1:0] i_snap_cover,
    input logic                           i_cover_set,
    input seq_hi_e                        i_first_hi,
    input seq_hi_e                        i_end_hi,
    input logic    [           SEQ_W-1:0] i_first_seq,
    input logic    [           SEQ_W-1:0] i_lost_from,
    input logic    [           SEQ_W-1:0] i_lost_upto,
    input logic    [           SEQ_W-1:0] i_start_seq,
    input logic    [GAPS_PER_CHANNEL-1:0] i_run_segments,
    input logic    [          CELL_W-1:0] i_cell,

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

  logic                                         deliver;
  logic                                         hold;
  logic [GAPS_PER_CHANNEL-1:0][      SEQ_W-1:0] run_lost;
  logic [GAPS_PER_CHANNEL-1:0][RECOVERED_W-1:0] run_recovered;
  logic [           SEQ_W-1:0]                  run_lost_sum;
  logic [     DISCARDED_W-1:0]                  run_recovered_sum;
  logic [           SEQ_W-1:0]                  last_lost;
  logic [     RECOVERED_W-1:0]                  last_recovered;

  assign deliver = i_verdict.deliver;
  assign hold    = i_verdict.hold;

  // next state row
  always_comb begin
    o_core = i_view;
    o_outcome = '0;

    if (i_reached) begin
      if (i_pkt.line == LINE_A) begin
        o_core.last_a_ns = i_pkt.timestamp;
        o_core.a_seen = 1'b1;
        o_core.a_stale = 1'b0;
        o_outcome.line_a_update = 1'b1;
      end else if (i_pkt.line == LINE_B) begin
        o_core.last_b_ns = i_pkt.timestamp;
        o_core.b_seen = 1'b1;
        o_core.a_stale = !i_fresh;
      end
    end

    if (i_start && !(i_start_queued && !i_ctrl_valid)) begin
      o_core.session_valid = 1'b1;
      o_core.current_id = i_pkt.session_id;
      o_outcome.session_change = 1'b1;
      if (i_restart) begin
        o_core.previous_valid = 1'b1;
        o_core.previous_id = i_view.current_id;
        o_outcome.restart = 1'b1;
      end
    end

    if (i_halt) begin
      o_core.halted = 1'b1;
    end

    if (o_outcome.session_change) begin
      o_core.snap_active = 1'b0;
    end
    if (i_quiesce || i_snapshot) begin
      o_core.snap_active = i_snap_active;
      o_core.snap_cover  = i_snap_cover;
    end

    o_core.frontier = i_steps.frontier;
    o_core.high_mark = i_steps.high_mark;
    o_core.open_gaps = i_steps.open;
    o_core.gaps = i_steps.gaps;
    o_core.appends = i_steps.appends;
    o_core.reserved = hold ? i_view.reserved + CELL_COUNT_W'(i_prep.need) : i_view.reserved;

    o_outcome.source = i_steps.source;
    o_outcome.narrow = i_prep.narrow;
    o_outcome.first_hi = i_first_hi;
    o_outcome.end_hi = i_end_hi;
    o_outcome.appended = i_steps.appended;
    o_outcome.held = hold;
    o_outcome.cover_set = i_snapshot && i_cover_set;

    // the list counts stay, because the lists themselves outlive the reset
    if (i_reset) begin
      o_core = '0;
      o_core.reserved = i_view.reserved;
      o_core.appends = i_steps.appends;
      o_outcome = '0;
      o_outcome.appended = i_steps.appended;
      for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
        o_outcome.source[bound] = CAND_W'(bound);
      end
    end

    if (!i_valid) begin
      o_outcome.held = 1'b0;
      o_outcome.appended = 1'b0;
    end

    // Lost counts pass as read whatever the decision, and only the tags of the gaps say how
    // they move, which keeps the wide counts off the decision selects. A reset clears the tags.
    o_core.lost = i_view.lost;
    o_core.lost_from = i_lost_from;
    o_core.lost_upto = i_lost_upto;
    o_core.recovered = i_view.recovered;
    o_core.held_recovered = (i_pkt.line == LINE_RETRANS) || (i_pkt.line == LINE_SNAPSHOT);
    o_core.held_from = i_verdict.kept_start[COUNT_W-1:0];
    o_core.held_upto = i_verdict.kept_end[COUNT_W-1:0];
  end

  // Counts of the segments that a run or a merge discards. They are summed from the row as
  // read for every candidate, and the decision only selects.
  always_comb begin
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      run_lost[gap] = i_run_segments[gap] ? i_view.lost[gap] : '0;
      run_recovered[gap] = i_run_segments[gap] ? i_view.recovered[gap] : '0;
    end
    run_lost_sum = wide_add_four(run_lost[0], run_lost[1], run_lost[2], run_lost[3]);
    run_recovered_sum = DISCARDED_W'(run_recovered[0]) + DISCARDED_W'(run_recovered[1]) +
        DISCARDED_W'(run_recovered[2]) + DISCARDED_W'(run_recovered[3]);

    last_lost = '0;
    last_recovered = '0;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (OPEN_GAPS_W'(gap + 1) == i_view.open_gaps) begin
        last_lost = i_view.lost[gap];
        last_recovered = i_view.recovered[gap];
      end
    end
  end

  assign o_first_seq = i_first_seq;
  assign o_line_update = i_reached && ((i_pkt.line == LINE_A) || (i_pkt.line == LINE_B));
  assign o_status = i_valid && (i_pkt.kind == EVENT_STATUS_READ);
  assign o_halt = i_halt;

  // port decision
  assign o_dec_valid = i_packet;
  always_comb begin
    o_dec.port = i_pkt.port;
    o_dec.tag = i_pkt.tag;
    o_dec.action = deliver ? ACTION_DELIVER : (hold ? ACTION_HOLD : ACTION_DROP);
    o_dec.reason = i_verdict.reason;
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

    if (i_verdict.quiesce_direct) begin
      o_dlv_valid = 1'b1;
      o_dlv.kind  = ITEM_QUIESCE;
    end else if (i_packet && (deliver || i_verdict.marker_direct || i_verdict.start_direct)) begin
      o_dlv_valid = 1'b1;
      o_dlv.port = i_pkt.port;
      o_dlv.tag = i_pkt.tag;
      o_dlv.line = i_pkt.line;
      o_dlv.session_start = i_verdict.start_direct;
      o_dlv.timestamp = i_pkt.timestamp;
      if (deliver) begin
        o_dlv.kind = ITEM_PACKET;
        o_dlv.flags[FLAG_RECOVERED] = (i_pkt.line == LINE_RETRANS);
        o_dlv.flags[FLAG_SNAPSHOT] = !i_live;
        o_dlv.lost_before = i_verdict.lost_start;
        o_dlv.seq = i_verdict.kept_start;
        o_dlv.payload_len = i_pkt.payload_len;
        o_dlv.framing = i_pkt.framing;
      end else if (i_verdict.marker_direct) begin
        o_dlv.kind  = ITEM_MARKER;
        o_dlv.seq   = i_verdict.lost_start;
        o_dlv.count = i_verdict.marker_end;
      end else begin
        o_dlv.kind  = ITEM_MARKER;
        o_dlv.seq   = i_start_seq;
        o_dlv.count = i_start_seq;
      end
    end
  end

  // list command, hold entry and gap updates
  always_comb begin
    o_gap = '0;
    o_gap.cmd_valid = (i_steps.count != '0);
    o_gap.cmd.channel = i_pkt.channel;
    o_gap.cmd.class_id = i_pkt.cfg.class_id;
    o_gap.cmd.dest_stream = i_pkt.cfg.dest_stream;
    o_gap.cmd.dest_ring = i_pkt.cfg.dest_ring;
    o_gap.cmd.ring = i_pkt.cfg.ring;
    o_gap.cmd.cells = hold ? CELL_COUNT_W'(i_prep.need) : '0;
    o_gap.cmd.uop_count = i_steps.count;
    o_gap.cmd.uops = i_steps.uops;
    o_gap.cmd_range = i_steps.range;

    o_gap.hold_valid = hold;
    o_gap.hold.port = i_pkt.port;
    o_gap.hold.tag = i_pkt.tag;
    o_gap.hold.first_cell = i_cell;
    o_gap.hold.cells = i_prep.need;
    o_gap.hold.header.channel = i_pkt.channel;
    o_gap.hold.header.line = i_pkt.line;
    o_gap.hold.header.port = i_pkt.port;
    o_gap.hold.header.flags[FLAG_RECOVERED] = (i_pkt.line == LINE_RETRANS);
    o_gap.hold.header.flags[FLAG_SNAPSHOT] = !i_live;
    o_gap.hold.header.seq = i_verdict.kept_start;
    o_gap.hold.header.timestamp = i_pkt.timestamp;
    o_gap.hold.header.payload_len = i_pkt.payload_len;
    o_gap.hold.header.framing = i_pkt.framing;

    o_gap.upd_valid = i_steps.upd_valid;
    for (int index = 0; index < GAP_UPDATES; index++) begin
      o_gap.upd[index] = i_steps.upd[index];
      o_gap.upd[index].channel = i_pkt.channel;
      o_gap.upd[index].session_id = o_core.current_id;
      o_gap.upd[index].cfg = i_pkt.cfg;
    end

    o_gap.dlv_lost = i_verdict.dlv_lost;
    o_gap.kept_valid = i_verdict.kept && (deliver || hold);
    o_gap.kept_start = i_verdict.kept_start;
    o_gap.kept_end = i_verdict.kept_end;
    o_gap.first_seq = i_first_seq;
    o_gap.discarded = '0;
    o_gap.discarded_recovered = '0;
    if (i_steps.discard_run) begin
      o_gap.discarded = run_lost_sum;
      o_gap.discarded_recovered = run_recovered_sum;
    end else if (i_steps.discard_last) begin
      o_gap.discarded = last_lost;
      o_gap.discarded_recovered = DISCARDED_W'(last_recovered);
    end
  end

  // counter row update, lost and recovered counts are added in the output stage
  always_comb begin
    o_cnt_valid = i_reached || i_steps.markers;
    o_cnt = '0;
    o_cnt.channel = i_pkt.channel;
    o_cnt.packet = i_reached;
    o_cnt.line = i_pkt.line;
    o_cnt.duplicate = (i_verdict.reason == DROP_DUPLICATE);
    o_cnt.gap = i_verdict.gap_found;
  end

endmodule
