module dfh_seq_view
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    // the packet's own range and cell need are used by the decision, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_prep_t    i_prep,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_core_t    i_base,
    input seq_core_t    i_ahead_core,
    input seq_outcome_t i_ahead_outcome,

    output seq_core_t                        o_view,
    output seq_cmp_t                         o_e_cmp,
    output seq_cmp_t                         o_h_cmp,
    output logic                             o_id_current,
    output logic                             o_id_previous,
    output logic                             o_fresh,
    output logic                             o_queue_empty,
    output logic                             o_quota_ok,
    output logic                             o_room_ok,
    output logic                             o_relevant,
    output logic                             o_above_high,
    output logic                             o_end_above_high,
    output logic      [GAPS_PER_CHANNEL-1:0] o_overlap,
    output logic      [                 1:0] o_target,
    output seq_fill_e                        o_fill,
    output logic      [      NUM_BOUNDS-1:0] o_cover_le,
    output logic      [      NUM_BOUNDS-1:0] o_cover_lt,
    output logic                             o_cover_stale
);

  seq_core_t                                    view;
  logic      [      NUM_BOUNDS-1:0][CAND_W-1:0] source;
  seq_cmp_t  [      NUM_BOUNDS-1:0]             bound_cmp;
  logic      [           SEQ_W-1:0]             bound_value       [NUM_BOUNDS];
  logic      [          HALF_W-1:0]             view_hi;
  logic      [          HALF_W-1:0]             view_first_hi;
  logic      [          HALF_W-1:0]             view_end_hi;
  logic                                         view_forward;
  logic                                         view_carry_up;
  logic                                         view_carry_down;
  logic      [      NUM_BOUNDS-1:0]             bound_hi_lt_first;
  logic      [      NUM_BOUNDS-1:0]             bound_hi_eq_first;
  logic      [      NUM_BOUNDS-1:0]             bound_hi_lt_end;
  logic      [      NUM_BOUNDS-1:0]             bound_hi_eq_end;
  logic      [      NUM_BOUNDS-1:0]             s_above;
  logic      [      NUM_BOUNDS-1:0]             s_at;
  logic      [      NUM_BOUNDS-1:0]             e_above;
  logic      [      NUM_BOUNDS-1:0]             e_below;
  logic      [GAPS_PER_CHANNEL-1:0]             overlap;
  logic      [GAPS_PER_CHANNEL-1:0]             starts_inside;
  logic      [GAPS_PER_CHANNEL-1:0]             ends_inside;
  logic      [                 1:0]             target;
  seq_fill_e                                    fill;
  logic      [      NUM_BOUNDS-1:0][CAND_W-1:0] cover_source;

  // state after the packet one stage ahead, and the compare set of each of its bounds
  always_comb begin
    view = i_prep.same_ahead ? i_ahead_core : i_base;

    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      source[bound] = i_prep.same_ahead ? i_ahead_outcome.source[bound] : CAND_W'(bound);
      if (i_ahead_outcome.narrow && !i_prep.narrow) begin
        if (source[bound] == CAND_W'(CAND_S)) begin
          source[bound] = CAND_W'(CAND_S_HI) + CAND_W'(i_ahead_outcome.first_hi);
        end else if (source[bound] == CAND_W'(CAND_END)) begin
          source[bound] = CAND_W'(CAND_END_HI) + CAND_W'(i_ahead_outcome.end_hi);
        end
      end
      bound_cmp[bound] = i_prep.cmp[source[bound]];

      // the cover is compared at full width, so a 4-byte value ahead always needs its high word
      cover_source[bound] = i_prep.same_ahead ? i_ahead_outcome.source[bound] : CAND_W'(bound);
      if (i_ahead_outcome.narrow) begin
        if (cover_source[bound] == CAND_W'(CAND_S)) begin
          cover_source[bound] = CAND_W'(CAND_S_HI) + CAND_W'(i_ahead_outcome.first_hi);
        end else if (cover_source[bound] == CAND_W'(CAND_END)) begin
          cover_source[bound] = CAND_W'(CAND_END_HI) + CAND_W'(i_ahead_outcome.end_hi);
        end
      end
      o_cover_le[bound] = i_prep.cover_le[cover_source[bound]];
      o_cover_lt[bound] = i_prep.cover_lt[cover_source[bound]];
    end

    o_id_current  = i_prep.id_current;
    o_id_previous = i_prep.id_previous;
    if (i_prep.same_ahead && i_ahead_outcome.session_change) begin
      o_id_current = i_prep.id_ahead;
      if (i_ahead_outcome.restart) begin
        o_id_previous = i_prep.id_current;
      end
    end

    if (i_prep.same_ahead && i_ahead_outcome.line_a_update) begin
      o_fresh = view.a_seen && i_prep.fresh_ahead;
    end else begin
      o_fresh = view.a_seen && i_prep.fresh_base;
    end

    o_queue_empty = i_prep.queue_empty && !(i_prep.same_ahead && i_ahead_outcome.appended);
    o_quota_ok = (i_prep.same_ahead && i_ahead_outcome.held) ? i_prep.quota_ahead : i_prep.quota_base;
    o_room_ok = i_ahead_outcome.held ? i_prep.room_ahead : i_prep.room_base;
  end

  // first open gap that the packet overlaps, before any session start
  always_comb begin
    bound_value[BOUND_E] = view.frontier;
    bound_value[BOUND_H] = view.high_mark;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      bound_value[BOUND_START+gap] = view.gaps[gap].start;
      bound_value[BOUND_END+gap]   = view.gaps[gap].end_seq;
    end

    // a 4-byte sequence is widened against the frontier, and the high words of the
    // widened range are compared here because a bound can lie 2^31 or more above it
    view_hi = view.frontier[SEQ_W-1:HALF_W];
    view_forward = bound_cmp[BOUND_E].forward || (bound_cmp[BOUND_E].clamp && (view_hi == '0));
    view_carry_up = bound_cmp[BOUND_E].forward && bound_cmp[BOUND_E].wrap_up;
    view_carry_down = !view_forward && bound_cmp[BOUND_E].wrap_down;
    view_first_hi = view_hi + HALF_W'(view_carry_up) - HALF_W'(view_carry_down);
    if (view_carry_up || (!view_carry_down && i_prep.end_wrap)) begin
      view_end_hi = view_hi + 1'b1;
    end else if (view_carry_down && !i_prep.end_wrap) begin
      view_end_hi = view_hi - 1'b1;
    end else begin
      view_end_hi = view_hi;
    end

    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      bound_hi_lt_first[bound] = bound_value[bound][SEQ_W-1:HALF_W] < view_first_hi;
      bound_hi_eq_first[bound] = bound_value[bound][SEQ_W-1:HALF_W] == view_first_hi;
      bound_hi_lt_end[bound]   = bound_value[bound][SEQ_W-1:HALF_W] < view_end_hi;
      bound_hi_eq_end[bound]   = bound_value[bound][SEQ_W-1:HALF_W] == view_end_hi;
      if (i_prep.narrow) begin
        s_above[bound] = bound_hi_lt_first[bound] ||
            (bound_hi_eq_first[bound] && bound_cmp[bound].wrap_down);
        s_at[bound] = bound_hi_eq_first[bound] && bound_cmp[bound].at;
        e_above[bound] = bound_hi_lt_end[bound] ||
            (bound_hi_eq_end[bound] && bound_cmp[bound].end_lo_above);
        e_below[bound] = !bound_hi_lt_end[bound] && !bound_hi_eq_end[bound] ||
            (bound_hi_eq_end[bound] && bound_cmp[bound].end_lo_below);
      end else begin
        s_above[bound] = bound_cmp[bound].forward;
        s_at[bound] = bound_cmp[bound].at;
        e_above[bound] = !bound_cmp[bound].duplicate;
        e_below[bound] = bound_cmp[bound].end_below;
      end
    end

    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      starts_inside[gap] = s_above[BOUND_START+gap];
      ends_inside[gap] = e_below[BOUND_END+gap];
      overlap[gap] = (OPEN_GAPS_W'(gap) < view.open_gaps) && view.session_valid &&
          e_above[BOUND_E] && !s_above[BOUND_END+gap] && !s_at[BOUND_END+gap] &&
          e_above[BOUND_START+gap];
    end

    target = 2'd0;
    for (int gap = GAPS_PER_CHANNEL - 1; gap >= 0; gap--) begin
      if (overlap[gap]) begin
        target = 2'(gap);
      end
    end

    case ({
      starts_inside[target], ends_inside[target]
    })
      2'b00:   fill = FILL_CLOSE;
      2'b01:   fill = FILL_FRONT;
      2'b10:   fill = FILL_BACK;
      default: fill = FILL_SPLIT;
    endcase
  end


  assign o_view = view;
  assign o_e_cmp = bound_cmp[BOUND_E];
  assign o_h_cmp = bound_cmp[BOUND_H];
  assign o_relevant = e_above[BOUND_E];
  assign o_above_high = s_above[BOUND_H];
  assign o_end_above_high = e_above[BOUND_H];
  assign o_overlap = overlap;
  assign o_target = target;
  assign o_fill = fill;
  assign o_cover_stale = i_prep.cover_ahead && !i_ahead_outcome.cover_set;

endmodule
