module dfh_seq_view
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    // the packet's own range and cell need are used by the decision, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_prep_t    i_prep,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_core_t    i_view,
    input seq_outcome_t i_view_outcome,
    input logic         i_ahead_held,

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
  seq_cmp_t                                     s_cmp;
  seq_cmp_t                                     end_cmp;
  logic      [           SEQ_W-1:0]             ahead_value       [NUM_BOUNDS];
  logic                                         view_forward;
  logic                                         view_carry_up;
  logic                                         view_carry_down;
  logic                                         view_end_up;
  logic                                         view_end_down;
  logic      [      NUM_BOUNDS-1:0]             bound_hi_same;
  logic      [      NUM_BOUNDS-1:0]             bound_hi_next;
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
  logic                                         s_cover_le;
  logic                                         s_cover_lt;
  logic                                         end_cover_le;
  logic                                         end_cover_lt;

  // state after the packet one stage ahead, and the compare set of each of its bounds
  always_comb begin
    view = i_view;

    // the range of the packet ahead, at the high words its own decision picked
    s_cmp = i_prep.cmp[CAND_S];
    end_cmp = i_prep.cmp[CAND_END];
    if (i_view_outcome.narrow) begin
      s_cmp   = i_prep.cmp[CAND_S_HI+int'(i_view_outcome.first_hi)];
      end_cmp = i_prep.cmp[CAND_END_HI+int'(i_view_outcome.end_hi)];
    end

    // the cover is compared at full width, so a 4-byte range ahead always needs its high word
    s_cover_le   = i_prep.cover_le[CAND_S];
    s_cover_lt   = i_prep.cover_lt[CAND_S];
    end_cover_le = i_prep.cover_le[CAND_END];
    end_cover_lt = i_prep.cover_lt[CAND_END];
    if (i_view_outcome.narrow) begin
      s_cover_le   = i_prep.cover_le[CAND_S_HI+int'(i_view_outcome.first_hi)];
      s_cover_lt   = i_prep.cover_lt[CAND_S_HI+int'(i_view_outcome.first_hi)];
      end_cover_le = i_prep.cover_le[CAND_END_HI+int'(i_view_outcome.end_hi)];
      end_cover_lt = i_prep.cover_lt[CAND_END_HI+int'(i_view_outcome.end_hi)];
    end

    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      source[bound] = i_view_outcome.source[bound];
      if (source[bound] == CAND_W'(CAND_S)) begin
        bound_cmp[bound] = s_cmp;
      end else if (source[bound] == CAND_W'(CAND_END)) begin
        bound_cmp[bound] = end_cmp;
      end else begin
        bound_cmp[bound] = i_prep.cmp[source[bound]];
      end

      if (source[bound] == CAND_W'(CAND_S)) begin
        o_cover_le[bound] = s_cover_le;
        o_cover_lt[bound] = s_cover_lt;
      end else if (source[bound] == CAND_W'(CAND_END)) begin
        o_cover_le[bound] = end_cover_le;
        o_cover_lt[bound] = end_cover_lt;
      end else begin
        o_cover_le[bound] = i_prep.cover_le[source[bound]];
        o_cover_lt[bound] = i_prep.cover_lt[source[bound]];
      end
    end

    o_id_current  = i_prep.id_current;
    o_id_previous = i_prep.id_previous;
    if (i_view_outcome.session_change) begin
      o_id_current = i_prep.id_ahead;
      if (i_view_outcome.restart) begin
        o_id_previous = i_prep.id_current;
      end
    end

    if (i_view_outcome.line_a_update) begin
      o_fresh = view.a_seen && i_prep.fresh_ahead;
    end else begin
      o_fresh = view.a_seen && i_prep.fresh_base;
    end

    o_queue_empty = i_prep.queue_empty && !i_view_outcome.appended;
    o_quota_ok = i_view_outcome.held ? i_prep.quota_ahead : i_prep.quota_base;
    o_room_ok = i_ahead_held ? i_prep.room_ahead : i_prep.room_base;
  end

  // first open gap that the packet overlaps, before any session start
  always_comb begin
    ahead_value[BOUND_E] = i_view.frontier;
    ahead_value[BOUND_H] = i_view.high_mark;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      ahead_value[BOUND_START+gap] = i_view.gaps[gap].start;
      ahead_value[BOUND_END+gap]   = i_view.gaps[gap].end_seq;
    end

    // A widened 4-byte sequence has the frontier's high word, one above or one below,
    // and every bound lies at or above the frontier. The bounds' high words are matched
    // against the frontier's ahead of the carry, from flops for the row that the
    // packet ahead wrote and one stage earlier for the row as read.
    bound_hi_same = i_prep.hi_same;
    bound_hi_next = i_prep.hi_next;
    if (i_prep.same_ahead) begin
      for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
        bound_hi_same[bound] = ahead_value[bound][SEQ_W-1:HALF_W] ==
            i_view.frontier[SEQ_W-1:HALF_W];
        bound_hi_next[bound] =
            next_word(ahead_value[bound][SEQ_W-1:HALF_W], i_view.frontier[SEQ_W-1:HALF_W]);
      end
    end

    view_forward = bound_cmp[BOUND_E].forward ||
        (bound_cmp[BOUND_E].clamp && bound_cmp[BOUND_E].bound_hi_zero);
    view_carry_up = bound_cmp[BOUND_E].forward && bound_cmp[BOUND_E].wrap_up;
    view_carry_down = !view_forward && bound_cmp[BOUND_E].wrap_down;
    view_end_up = view_carry_up || (!view_carry_down && i_prep.end_wrap);
    view_end_down = view_carry_down && !i_prep.end_wrap;

    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      bound_hi_lt_first[bound] = bound_hi_same[bound] && view_carry_up;
      bound_hi_eq_first[bound] = (bound_hi_same[bound] && !view_carry_up && !view_carry_down) ||
          (bound_hi_next[bound] && view_carry_up);
      bound_hi_lt_end[bound] = bound_hi_same[bound] && view_end_up;
      bound_hi_eq_end[bound] = (bound_hi_same[bound] && !view_end_up && !view_end_down) ||
          (bound_hi_next[bound] && view_end_up);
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
  assign o_cover_stale = i_prep.cover_ahead && !i_view_outcome.cover_set;

endmodule
