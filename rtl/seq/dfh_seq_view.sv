module dfh_seq_view
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic         [CHANNEL_W-1:0] i_channel,
    // the packet's own range and cell need are used by the decision, not here
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_prep_t                    i_prep,
    /* verilator lint_on UNUSEDSIGNAL */
    input seq_core_t                    i_view,
    input seq_outcome_t                 i_view_outcome,
    input logic                         i_ahead_held,

    // pops reported in the decision cycle
    input logic                 i_pop_valid,
    input logic [CHANNEL_W-1:0] i_pop_channel,

    output seq_prep_t o_prep,
    output seq_look_t o_look
);

  seq_prep_t                                         prep;
  logic      [      NUM_BOUNDS-1:0]                  cover_le;
  logic      [      NUM_BOUNDS-1:0]                  cover_lt;
  logic                                              id_current;
  logic                                              id_previous;
  logic                                              fresh;
  logic                                              queue_empty;
  logic                                              quota_ok;
  logic                                              room_ok;
  seq_core_t                                         view;
  logic      [      NUM_BOUNDS-1:0][     CAND_W-1:0] source;
  seq_cmp_t  [      NUM_BOUNDS-1:0]                  bound_cmp;
  seq_cmp_t                                          s_cmp;
  seq_cmp_t                                          end_cmp;
  logic      [           SEQ_W-1:0]                  ahead_value       [NUM_BOUNDS];
  logic                                              view_forward;
  logic                                              view_carry_up;
  logic                                              view_carry_down;
  logic                                              view_end_up;
  logic                                              view_end_down;
  logic      [      NUM_BOUNDS-1:0]                  bound_hi_same;
  logic      [      NUM_BOUNDS-1:0]                  bound_hi_next;
  logic      [      NUM_BOUNDS-1:0]                  bound_hi_lt_first;
  logic      [      NUM_BOUNDS-1:0]                  bound_hi_eq_first;
  logic      [      NUM_BOUNDS-1:0]                  bound_hi_lt_end;
  logic      [      NUM_BOUNDS-1:0]                  bound_hi_eq_end;
  logic      [      NUM_BOUNDS-1:0]                  s_above;
  logic      [      NUM_BOUNDS-1:0]                  s_at;
  logic      [      NUM_BOUNDS-1:0]                  e_above;
  logic      [      NUM_BOUNDS-1:0]                  e_below;
  logic      [GAPS_PER_CHANNEL-1:0]                  overlap;
  logic      [GAPS_PER_CHANNEL-1:0]                  starts_inside;
  logic      [GAPS_PER_CHANNEL-1:0]                  ends_inside;
  logic      [                 1:0]                  target;
  seq_fill_e                                         fill;
  logic      [GAPS_PER_CHANNEL-1:0][      SEQ_W-1:0] lost_first;
  logic      [GAPS_PER_CHANNEL-1:0][      SEQ_W-1:0] lost_second;
  logic      [GAPS_PER_CHANNEL-1:0][      SEQ_W-1:0] lost_range;
  logic      [GAPS_PER_CHANNEL-1:0][      SEQ_W-1:0] resolved;
  logic      [         COUNT_W-1:0]                  held_count;
  logic      [GAPS_PER_CHANNEL-1:0][RECOVERED_W-1:0] recovered_first;
  logic      [GAPS_PER_CHANNEL-1:0][RECOVERED_W-1:0] recovered_second;
  logic      [GAPS_PER_CHANNEL-1:0][RECOVERED_W-1:0] recovered;
  logic      [GAPS_PER_CHANNEL-1:0]                  passed;
  logic                                              run;
  logic      [     OPEN_GAPS_W-1:0]                  far_gap;
  logic                                              far_front;
  logic                                              far_close;
  logic                                              s_cover_le;
  logic                                              s_cover_lt;
  logic                                              end_cover_le;
  logic                                              end_cover_lt;

  // the lost counts that the decision ahead left as tags
  always_comb begin
    resolved = i_view.lost;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      lost_first[gap]  = '0;
      lost_second[gap] = '0;
      lost_range[gap]  = '0;
      if (i_view.gaps[gap].sum_tag.first_valid) begin
        lost_first[gap] = i_view.lost[i_view.gaps[gap].sum_tag.first];
      end
      if (i_view.gaps[gap].sum_tag.second_valid) begin
        lost_second[gap] = i_view.lost[i_view.gaps[gap].sum_tag.second];
      end
      if (i_view.gaps[gap].sum_tag.ranged) begin
        lost_range[gap] = i_view.lost_upto;
      end
      resolved[gap] = wide_add_range(
        lost_first[gap],
        lost_second[gap],
        lost_range[gap],
        i_view.lost_from,
        i_view.gaps[gap].sum_tag.ranged
      );
    end
  end

  // the recovered counts, from the same tags and the reply packet held
  always_comb begin
    held_count = i_view.held_recovered ? (i_view.held_upto - i_view.held_from) : '0;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      recovered_first[gap]  = '0;
      recovered_second[gap] = '0;
      if (i_view.gaps[gap].sum_tag.first_valid) begin
        recovered_first[gap] = i_view.recovered[i_view.gaps[gap].sum_tag.first];
      end
      if (i_view.gaps[gap].sum_tag.second_valid) begin
        recovered_second[gap] = i_view.recovered[i_view.gaps[gap].sum_tag.second];
      end
      recovered[gap] = recovered_add(
        recovered_first[gap],
        recovered_second[gap],
        i_view.gaps[gap].sum_tag.held ? RECOVERED_W'(held_count) : '0
      );
    end
  end

  // a pop reported in the decision cycle empties a queue of one
  always_comb begin
    prep = i_prep;
    prep.queue_empty = i_prep.queue_empty ||
        (i_prep.queue_one && i_pop_valid && (i_pop_channel == i_channel));
  end

  // state after the packet one stage ahead, and the compare set of each of its bounds
  always_comb begin
    view = i_view;
    view.lost = resolved;
    view.recovered = recovered;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      view.gaps[gap].sum_tag = '{first_valid: 1'b1, first: 2'(gap), default: '0};
    end

    // the range of the packet ahead, at the high words its own decision picked
    s_cmp   = prep.cmp[CAND_S];
    end_cmp = prep.cmp[CAND_END];
    if (i_view_outcome.narrow) begin
      s_cmp   = prep.cmp[CAND_S_HI+int'(i_view_outcome.first_hi)];
      end_cmp = prep.cmp[CAND_END_HI+int'(i_view_outcome.end_hi)];
    end

    // the cover is compared at full width, so a 4-byte range ahead always needs its high word
    s_cover_le   = prep.cover_le[CAND_S];
    s_cover_lt   = prep.cover_lt[CAND_S];
    end_cover_le = prep.cover_le[CAND_END];
    end_cover_lt = prep.cover_lt[CAND_END];
    if (i_view_outcome.narrow) begin
      s_cover_le   = prep.cover_le[CAND_S_HI+int'(i_view_outcome.first_hi)];
      s_cover_lt   = prep.cover_lt[CAND_S_HI+int'(i_view_outcome.first_hi)];
      end_cover_le = prep.cover_le[CAND_END_HI+int'(i_view_outcome.end_hi)];
      end_cover_lt = prep.cover_lt[CAND_END_HI+int'(i_view_outcome.end_hi)];
    end

    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      source[bound] = i_view_outcome.source[bound];
      if (source[bound] == CAND_W'(CAND_S)) begin
        bound_cmp[bound] = s_cmp;
      end else if (source[bound] == CAND_W'(CAND_END)) begin
        bound_cmp[bound] = end_cmp;
      end else begin
        bound_cmp[bound] = prep.cmp[source[bound]];
      end

      if (source[bound] == CAND_W'(CAND_S)) begin
        cover_le[bound] = s_cover_le;
        cover_lt[bound] = s_cover_lt;
      end else if (source[bound] == CAND_W'(CAND_END)) begin
        cover_le[bound] = end_cover_le;
        cover_lt[bound] = end_cover_lt;
      end else begin
        cover_le[bound] = prep.cover_le[source[bound]];
        cover_lt[bound] = prep.cover_lt[source[bound]];
      end
    end

    id_current  = prep.id_current;
    id_previous = prep.id_previous;
    if (i_view_outcome.session_change) begin
      id_current = prep.id_ahead;
      if (i_view_outcome.restart) begin
        id_previous = prep.id_current;
      end
    end

    if (i_view_outcome.line_a_update) begin
      fresh = view.a_seen && prep.fresh_ahead;
    end else begin
      fresh = view.a_seen && prep.fresh_base;
    end

    queue_empty = prep.queue_empty && !i_view_outcome.appended;
    quota_ok = i_view_outcome.held ? prep.quota_ahead : prep.quota_base;
    room_ok = i_ahead_held ? prep.room_ahead : prep.room_base;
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
    bound_hi_same = prep.hi_same;
    bound_hi_next = prep.hi_next;
    if (prep.same_ahead) begin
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
    view_end_up = view_carry_up || (!view_carry_down && prep.end_wrap);
    view_end_down = view_carry_down && !prep.end_wrap;

    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      bound_hi_lt_first[bound] = bound_hi_same[bound] && view_carry_up;
      bound_hi_eq_first[bound] = (bound_hi_same[bound] && !view_carry_up && !view_carry_down) ||
          (bound_hi_next[bound] && view_carry_up);
      bound_hi_lt_end[bound] = bound_hi_same[bound] && view_end_up;
      bound_hi_eq_end[bound] = (bound_hi_same[bound] && !view_end_up && !view_end_down) ||
          (bound_hi_next[bound] && view_end_up);
      if (prep.narrow) begin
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

    // a packet that runs through a gap and the whole segment behind it
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      passed[gap] = (OPEN_GAPS_W'(gap) < view.open_gaps) && e_above[BOUND_END+gap];
      if (OPEN_GAPS_W'(gap + 1) < view.open_gaps) begin
        passed[gap] = passed[gap] && !e_below[BOUND_START+gap+1];
      end else begin
        passed[gap] = passed[gap] && !e_below[BOUND_H];
      end
    end
    run = (overlap != '0) && passed[target];

    // the first gap behind the target that the packet does not run through
    far_gap = view.open_gaps;
    for (int gap = GAPS_PER_CHANNEL - 1; gap >= 0; gap--) begin
      if ((gap > int'(target)) && !passed[gap]) begin
        far_gap = OPEN_GAPS_W'(gap);
      end
    end
    far_front = 1'b0;
    far_close = 1'b0;
    for (int gap = 1; gap < GAPS_PER_CHANNEL; gap++) begin
      if ((OPEN_GAPS_W'(gap) == far_gap) && (far_gap < view.open_gaps)) begin
        far_front = e_above[BOUND_START+gap] && e_below[BOUND_END+gap];
        far_close = !e_below[BOUND_END+gap];
      end
    end
  end


  assign o_look.view = view;
  assign o_look.id_current = id_current;
  assign o_look.id_previous = id_previous;
  assign o_look.fresh = fresh;
  assign o_look.queue_empty = queue_empty;
  assign o_look.quota_ok = quota_ok;
  assign o_look.room_ok = room_ok;
  assign o_look.cover_le = cover_le;
  assign o_look.cover_lt = cover_lt;
  assign o_look.e_cmp = bound_cmp[BOUND_E];
  assign o_look.h_cmp = bound_cmp[BOUND_H];
  assign o_look.relevant = e_above[BOUND_E];
  assign o_look.above_high = s_above[BOUND_H];
  assign o_look.end_above_high = e_above[BOUND_H];
  assign o_look.overlap = overlap;
  assign o_look.target = target;
  assign o_look.fill = fill;
  assign o_look.run = run;
  assign o_look.far_gap = far_gap;
  assign o_look.far_front = far_front;
  assign o_look.far_close = far_close;
  assign o_look.cover_stale = prep.cover_ahead && !i_view_outcome.cover_set;
  assign o_prep = prep;

endmodule
