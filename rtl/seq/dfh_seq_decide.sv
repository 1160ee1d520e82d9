module dfh_seq_decide
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic         i_valid,
    // the packet is passed whole, and its event and snapshot fields have no use here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t     i_pkt,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_prep_t    i_prep,
    input seq_core_t    i_base,
    input seq_core_t    i_ahead_core,
    input seq_outcome_t i_ahead_outcome,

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
    output logic                       o_halt
);

  logic                       is_packet;
  logic                       is_reset;
  seq_core_t                  view;
  seq_cand_e                  view_cand;
  logic                       view_hi_zero;
  logic                       id_current;
  logic                       id_previous;
  logic                       fresh;

  logic                       disabled;
  logic                       reached;
  logic                       line_drop;
  logic                       new_session;
  logic                       current_match;
  logic                       stale;
  logic                       change;
  logic                       halt;
  logic                       restart;
  logic                       start;
  logic                       join_first;

  seq_cand_e                  cand;
  seq_cmp_t                   cmp;
  logic         [  SEQ_W-1:0] frontier;
  logic         [ HALF_W-1:0] frontier_hi;
  logic         [ HALF_W-1:0] frontier_hi_inc;
  logic         [ HALF_W-1:0] frontier_hi_dec;
  logic                       hi_zero;
  logic                       forward;
  logic                       duplicate;
  logic                       carry_up;
  logic                       carry_down;
  logic                       end_up;
  logic                       end_down;
  logic         [ HALF_W-1:0] first_hi;
  logic         [ HALF_W-1:0] end_hi;
  logic         [  SEQ_W-1:0] first_seq;
  logic         [  SEQ_W-1:0] end_seq;

  logic                       deliver;
  logic                       marker;
  logic         [  SEQ_W-1:0] lost;
  logic         [  SEQ_W-1:0] out_seq;
  logic         [COUNT_W-1:0] out_count;
  logic         [COUNT_W-1:0] out_skip;
  logic         [  SEQ_W-1:0] frontier_nxt;
  seq_move_e                  move;
  drop_reason_e               reason;

  assign is_packet = i_valid && (i_pkt.kind == EVENT_NONE);
  assign is_reset  = i_valid && (i_pkt.kind == EVENT_CHANNEL_RESET);

  // state after the packet one stage ahead
  always_comb begin
    view = i_prep.same_ahead ? i_ahead_core : i_base;

    view_cand = CAND_BASE;
    if (i_prep.same_ahead) begin
      case (i_ahead_outcome.move)
        MOVE_END: view_cand = CAND_END;
        MOVE_FIRST: view_cand = CAND_FIRST;
        default: view_cand = CAND_BASE;
      endcase
    end

    view_hi_zero = (view.frontier[SEQ_W-1:HALF_W] == '0);

    id_current   = i_prep.id_current;
    id_previous  = i_prep.id_previous;
    if (i_prep.same_ahead && i_ahead_outcome.session_change) begin
      id_current = i_prep.id_ahead;
      if (i_ahead_outcome.restart) begin
        id_previous = i_prep.id_current;
      end
    end

    if (i_prep.same_ahead && i_ahead_outcome.line_a_update) begin
      fresh = view.a_seen && i_prep.fresh_ahead;
    end else begin
      fresh = view.a_seen && i_prep.fresh_base;
    end
  end

  // checks before sequencing
  always_comb begin
    disabled = !i_pkt.cfg.enable || view.halted;
    reached  = is_packet && i_pkt.hit && !disabled && !i_pkt.malformed;

    case (i_pkt.line)
      LINE_SNAPSHOT: line_drop = 1'b1;
      LINE_B: begin
        line_drop = (i_pkt.cfg.arb_mode == ARB_SINGLE_LINE) ||
            ((i_pkt.cfg.arb_mode == ARB_A_PRIMARY) && fresh);
      end
      default: line_drop = 1'b0;
    endcase

    new_session = !view.session_valid;
    current_match = view.session_valid && id_current;
    stale = view.session_valid && !current_match && view.previous_valid && id_previous;
    change = view.session_valid && !current_match && !stale;
    halt = reached && !line_drop && change && i_pkt.cfg.halt_on_session;
    restart = change && !i_pkt.cfg.halt_on_session;
    start = reached && !line_drop && (new_session || restart);
    join_first = start && i_pkt.cfg.join_on_first;
  end

  // select the compare set of the frontier this packet meets
  always_comb begin
    cand = start ? CAND_OWN : view_cand;
    cmp = i_prep.cmp[cand];
    frontier = start ? SEQ_W'(i_pkt.cfg.first_seq) : view.frontier;
    frontier_hi = frontier[SEQ_W-1:HALF_W];
    hi_zero = start || view_hi_zero;

    forward = cmp.forward || (cmp.clamp && hi_zero);
    duplicate = !forward && cmp.duplicate;

    // high words of the widened first and end sequences
    carry_up = cmp.forward && cmp.wrap_up;
    carry_down = !forward && cmp.wrap_down;
    end_up = carry_up || (!carry_down && i_prep.end_wrap);
    end_down = carry_down && !i_prep.end_wrap;

    frontier_hi_inc = frontier_hi + 1'b1;
    frontier_hi_dec = frontier_hi - 1'b1;
    first_hi = carry_up ? frontier_hi_inc : (carry_down ? frontier_hi_dec : frontier_hi);
    end_hi = end_up ? frontier_hi_inc : (end_down ? frontier_hi_dec : frontier_hi);

    // without a session a sequence is taken as it is
    if (join_first || !i_prep.narrow || (!view.session_valid && !start)) begin
      first_seq = i_pkt.seq;
      end_seq   = i_prep.end_seq;
    end else begin
      first_seq = {first_hi, i_pkt.seq[HALF_W-1:0]};
      end_seq   = {end_hi, i_prep.end_seq[HALF_W-1:0]};
    end

    if (join_first) begin
      forward   = 1'b0;
      duplicate = 1'b0;
      frontier  = i_pkt.seq;
    end
  end

  // decision
  always_comb begin
    deliver = 1'b0;
    marker = 1'b0;
    lost = '0;
    out_seq = frontier;
    out_count = i_prep.count;
    out_skip = '0;
    frontier_nxt = view.frontier;
    move = MOVE_NONE;
    reason = DROP_NONE;

    if (!is_packet) begin
      reason = DROP_NONE;
    end else if (!i_pkt.hit) begin
      reason = DROP_LOOKUP_MISS;
    end else if (disabled) begin
      reason = DROP_DISABLED;
    end else if (i_pkt.malformed) begin
      reason = DROP_MALFORMED;
    end else if (line_drop) begin
      reason = DROP_LINE_POLICY;
    end else if (stale) begin
      reason = DROP_STALE_SESSION;
    end else if (halt) begin
      reason = DROP_DISABLED;
    end else if (i_pkt.heartbeat) begin
      if (forward) begin
        marker = 1'b1;
        lost = cmp.lost;
        frontier_nxt = first_seq;
        move = MOVE_END;
      end else if (start) begin
        marker = 1'b1;
        frontier_nxt = frontier;
        move = join_first ? MOVE_END : MOVE_FIRST;
      end
    end else if (duplicate) begin
      reason = DROP_DUPLICATE;
      if (start) begin
        marker = 1'b1;
        frontier_nxt = frontier;
        move = MOVE_FIRST;
      end
    end else begin
      deliver = 1'b1;
      frontier_nxt = end_seq;
      move = MOVE_END;
      if (forward) begin
        lost = cmp.lost;
        out_seq = first_seq;
      end else if (!join_first) begin
        out_skip  = cmp.head_skip;
        out_count = cmp.tail_count;
      end else begin
        out_seq = first_seq;
      end
    end
  end

  // next state row
  always_comb begin
    o_core = view;
    o_outcome = '0;
    o_outcome.move = move;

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

    if (start) begin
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

    o_core.frontier = frontier_nxt;
    o_core.high_mark = frontier_nxt;
    o_core.open_gaps = '0;
    o_core.gaps = '0;
    o_core.held_cells = '0;

    if (is_reset) begin
      o_core = '0;
      o_outcome = '0;
      o_outcome.move = MOVE_RESET;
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
    o_dec.action = deliver ? ACTION_DELIVER : ACTION_DROP;
    o_dec.reason = reason;
  end

  // delivery-order entry
  always_comb begin
    o_dlv = '0;
    o_dlv.channel = i_pkt.channel;
    o_dlv.class_id = i_pkt.cfg.class_id;
    o_dlv.dest_stream = i_pkt.cfg.dest_stream;
    o_dlv.dest_ring = i_pkt.cfg.dest_ring;
    o_dlv.ring = i_pkt.cfg.ring;
    o_dlv_valid = 1'b0;

    if (i_valid && (i_pkt.kind == EVENT_QUIESCE)) begin
      o_dlv_valid = 1'b1;
      o_dlv.kind  = ITEM_QUIESCE;
    end else if (is_packet && (deliver || marker)) begin
      o_dlv_valid = 1'b1;
      o_dlv.port = i_pkt.port;
      o_dlv.tag = i_pkt.tag;
      o_dlv.line = i_pkt.line;
      o_dlv.session_start = start;
      o_dlv.timestamp = i_pkt.timestamp;
      if (deliver) begin
        o_dlv.kind = ITEM_PACKET;
        o_dlv.flags[FLAG_RECOVERED] = (i_pkt.line == LINE_RETRANS);
        o_dlv.lost_before = lost;
        o_dlv.seq = out_seq;
        o_dlv.count = SEQ_W'(out_count);
        o_dlv.head_skip = out_skip;
        o_dlv.payload_len = i_pkt.payload_len;
        o_dlv.framing = i_pkt.framing;
      end else begin
        o_dlv.kind  = ITEM_MARKER;
        o_dlv.seq   = frontier;
        o_dlv.count = lost;
      end
    end
  end

  // counter row update
  always_comb begin
    o_cnt_valid = reached;
    o_cnt = '0;
    o_cnt.channel = i_pkt.channel;
    o_cnt.packet = 1'b1;
    o_cnt.line = i_pkt.line;
    o_cnt.duplicate = (reason == DROP_DUPLICATE);
    o_cnt.gap = (lost != '0);
    o_cnt.lost = lost;
    if (deliver && (i_pkt.line == LINE_RETRANS)) begin
      o_cnt.recovered = out_count;
    end
  end

endmodule
