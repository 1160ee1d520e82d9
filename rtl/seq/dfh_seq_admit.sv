module dfh_seq_admit
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic      i_packet,
    // the checks read only part of the packet, its row and its compares
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t  i_pkt,
    input seq_prep_t i_prep,
    input seq_core_t i_view,
    input seq_cmp_t  i_e_cmp,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_cmp_t  i_h_cmp,
    input logic      i_id_current,
    input logic      i_id_previous,
    input logic      i_fresh,
    input logic      i_in_gap,
    input logic      i_queue_empty,
    input logic      i_relevant,
    input logic      i_above_high,
    input logic      i_end_above_high,

    // checks before sequencing
    output logic                   o_disabled,
    output logic                   o_reached,
    output logic                   o_line_drop,
    output logic                   o_live,
    output logic                   o_snapshot,
    output logic                   o_stale,
    output logic                   o_halt,
    output logic                   o_restart,
    output logic                   o_start,
    output logic                   o_join_first,
    output logic [OPEN_GAPS_W-1:0] o_closed,
    output logic                   o_start_queued,

    // the packet's range, widened against the frontier it meets
    output logic                o_wide,
    output logic    [SEQ_W-1:0] o_first_seq,
    output logic    [SEQ_W-1:0] o_end_seq,
    output seq_hi_e             o_first_hi,
    output seq_hi_e             o_end_hi,
    output logic                o_relevant,
    output logic                o_above_high,
    output logic                o_end_above_high,
    output logic    [SEQ_W-1:0] o_start_seq
);

  logic                  new_session;
  logic                  current_match;
  logic                  change;
  /* verilator lint_off UNUSEDSIGNAL */
  seq_cmp_t              e_cmp;
  seq_cmp_t              h_cmp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic     [HALF_W-1:0] frontier_hi;
  logic     [HALF_W-1:0] frontier_hi_inc;
  logic     [HALF_W-1:0] frontier_hi_dec;
  logic                  hi_zero;
  logic                  far;
  logic                  forward;
  logic                  carry_up;
  logic                  carry_down;
  logic                  end_up;
  logic                  end_down;
  logic     [HALF_W-1:0] first_hi;
  logic     [HALF_W-1:0] end_hi;

  // checks before sequencing
  always_comb begin
    o_disabled = !i_pkt.cfg.enable || i_view.halted;
    o_reached = i_packet && i_pkt.hit && !o_disabled && !i_pkt.malformed;

    o_live = (i_pkt.line != LINE_SNAPSHOT);
    o_snapshot = o_reached && !o_live && (i_pkt.cfg.recovery_mode == RECOVERY_SNAPSHOT);

    case (i_pkt.line)
      LINE_SNAPSHOT: o_line_drop = (i_pkt.cfg.recovery_mode != RECOVERY_SNAPSHOT);
      LINE_B: begin
        o_line_drop = (i_pkt.cfg.arb_mode == ARB_SINGLE_LINE) ||
            ((i_pkt.cfg.arb_mode == ARB_A_PRIMARY) && i_fresh && !i_in_gap);
      end
      default: o_line_drop = 1'b0;
    endcase

    new_session = !i_view.session_valid;
    current_match = i_view.session_valid && i_id_current;
    o_stale = i_view.session_valid && !current_match && i_view.previous_valid && i_id_previous;
    change = i_view.session_valid && !current_match && !o_stale;
    o_halt = o_reached && o_live && !o_line_drop && change && i_pkt.cfg.halt_on_session;
    o_restart = change && !i_pkt.cfg.halt_on_session;
    o_start = o_reached && o_live && !o_line_drop && (new_session || o_restart);
    o_join_first = o_start && i_pkt.cfg.join_on_first;

    o_closed = o_restart ? i_view.open_gaps : '0;
    o_start_queued = o_start && !(i_queue_empty && (o_closed == '0));
  end

  // widen against the frontier this packet meets
  always_comb begin
    if (o_start) begin
      e_cmp = i_prep.cmp[CAND_OWN];
      h_cmp = i_prep.cmp[CAND_OWN];
      frontier_hi = '0;
    end else begin
      e_cmp = i_e_cmp;
      h_cmp = i_h_cmp;
      frontier_hi = i_view.frontier[SEQ_W-1:HALF_W];
    end
    hi_zero = o_start || e_cmp.bound_hi_zero;
    far = i_prep.narrow && e_cmp.clamp && hi_zero;
    forward = e_cmp.forward || far;

    carry_up = e_cmp.forward && e_cmp.wrap_up;
    carry_down = !forward && e_cmp.wrap_down;
    end_up = carry_up || (!carry_down && i_prep.end_wrap);
    end_down = carry_down && !i_prep.end_wrap;

    // Step the row's high word ahead of the session checks and give a start the steps of a zero
    // word, because carry chains behind o_start do not fit the decision loop. The selects are
    // and-or so that synthesis does not share the two chains.
    frontier_hi_inc = o_start ? HALF_W'(1'b1) : i_view.frontier[SEQ_W-1:HALF_W] + 1'b1;
    frontier_hi_dec = o_start ? '1 : i_view.frontier[SEQ_W-1:HALF_W] - 1'b1;
    first_hi = ({HALF_W{carry_up}} & frontier_hi_inc) |
        ({HALF_W{carry_down && !carry_up}} & frontier_hi_dec) |
        ({HALF_W{!carry_up && !carry_down}} & frontier_hi);
    end_hi = ({HALF_W{end_up}} & frontier_hi_inc) |
        ({HALF_W{end_down && !end_up}} & frontier_hi_dec) |
        ({HALF_W{!end_up && !end_down}} & frontier_hi);

    // without a session a sequence is taken as it is
    if (o_join_first || !i_prep.narrow || (!i_view.session_valid && !o_start)) begin
      o_first_seq = i_pkt.seq;
      o_end_seq = i_prep.end_seq;
      o_first_hi = HI_ZERO;
      o_end_hi = i_prep.end_seq[HALF_W] ? HI_ONE : HI_ZERO;
    end else begin
      o_first_seq = {first_hi, i_pkt.seq[HALF_W-1:0]};
      o_end_seq   = {end_hi, i_prep.end_seq[HALF_W-1:0]};
      if (o_start) begin
        o_first_hi = carry_up ? HI_ONE : HI_ZERO;
        o_end_hi   = end_up ? HI_ONE : HI_ZERO;
      end else begin
        o_first_hi = carry_up ? HI_INC : (carry_down ? HI_DEC : HI_SAME);
        o_end_hi   = end_up ? HI_INC : (end_down ? HI_DEC : HI_SAME);
      end
    end

    if (o_join_first) begin
      o_start_seq = i_pkt.seq;
      o_relevant = !i_pkt.heartbeat;
      o_above_high = 1'b0;
      o_end_above_high = !i_pkt.heartbeat;
    end else if (o_start) begin
      o_start_seq = SEQ_W'(i_pkt.cfg.first_seq);
      o_relevant = !e_cmp.duplicate || far;
      o_above_high = h_cmp.forward || far;
      o_end_above_high = !h_cmp.duplicate || far;
    end else begin
      o_start_seq = SEQ_W'(i_pkt.cfg.first_seq);
      o_relevant = i_relevant;
      o_above_high = i_above_high;
      o_end_above_high = i_end_above_high;
    end
  end

  assign o_wide = h_cmp.wide;

endmodule
