module dfh_seq_prep
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // stage 1
    input logic                  i_valid,
    input seq_pkt_t              i_pkt,
    input logic                  i_narrow,
    input logic     [ SEQ_W-1:0] i_end,
    input logic     [NEED_W-1:0] i_need,
    input seq_row_t              i_row,
    input logic                  i_same,
    input logic     [ SEQ_W-1:0] i_own_cover,

    // dfh_gap counts of the packet's channel, and pops one cycle after the pop
    input logic [    APPEND_W-1:0] i_pop_count,
    input logic [CELL_COUNT_W-1:0] i_freed_cells,
    input logic [CELL_COUNT_W-1:0] i_freed_total,
    input logic                    i_pop_valid,
    input logic [   CHANNEL_W-1:0] i_pop_channel,
    input logic [            13:0] i_watermark,

    // the packet one stage ahead, in its decision, and the row it decided
    input logic                   i_ahead_valid,
    // the decision stage registers are passed whole and read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input seq_pkt_t               i_ahead_pkt,
    input seq_prep_t              i_ahead_prep,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [HALF_W-1:0] i_ahead_frontier_hi,
    input seq_core_t              i_decided_core,
    input logic                   i_cell_take,

    // stage 2
    output logic      o_valid,
    output seq_pkt_t  o_pkt,
    output seq_prep_t o_prep,
    output seq_core_t o_base,
    output seq_line_t o_line
);

  localparam int FRESH_SUM_W = HALF_W + 2;
  localparam int ROOM_W = CELL_COUNT_W + 1;
  localparam logic [13:0] WATERMARK_CAP = 14'(NUM_CELLS - 8);

  logic                        narrow_r;
  logic     [       SEQ_W-1:0] end_r;
  logic     [      NEED_W-1:0] need_r;
  logic     [    APPEND_W-1:0] pop_r;
  logic     [    APPEND_W-1:0] pops;
  logic     [CELL_COUNT_W-1:0] freed_r;
  logic     [CELL_COUNT_W-1:0] freed_total_r;
  logic     [CELL_COUNT_W-1:0] reserved_total_r;
  logic     [            13:0] watermark_r;
  logic     [CELL_COUNT_W-1:0] held_cells;
  logic     [CELL_COUNT_W-1:0] held_total;
  seq_row_t                    row_r;
  logic                        match_d_r;
  logic                        same_r;
  logic     [       SEQ_W-1:0] own_cover_r;
  logic                        ahead_cover;
  logic     [       SEQ_W-1:0] cand_frontier    [NUM_CANDS];
  logic     [      HALF_W-1:0] ahead_view_hi;
  logic     [      HALF_W-1:0] hi_cand          [   NUM_HI];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_pkt         <= i_pkt;
    narrow_r      <= i_narrow;
    end_r         <= i_end;
    need_r        <= i_need;
    pop_r         <= i_pop_count + APPEND_W'(i_pop_valid && (i_pop_channel == i_pkt.channel));
    freed_r       <= i_freed_cells;
    freed_total_r <= i_freed_total;
    row_r         <= i_row;
    match_d_r     <= i_ahead_valid && i_ahead_pkt.hit && (i_ahead_pkt.channel == i_pkt.channel);
    same_r        <= i_same;
    own_cover_r   <= i_own_cover;
  end

  // stage 2, every subtraction and wide compare of the decision
  always_comb begin
    o_base = row_r.core;
    if (match_d_r) begin
      o_base = i_decided_core;
    end
  end

  assign o_line = row_r.line;

  // the range of a 4-byte packet one stage ahead gets its high word only in its own
  // decision, so the packet behind it is compared against every high word that
  // decision can pick
  assign ahead_view_hi = i_ahead_frontier_hi;

  always_comb begin
    hi_cand[HI_DEC] = ahead_view_hi - 1'b1;
    hi_cand[HI_SAME] = ahead_view_hi;
    hi_cand[HI_INC] = ahead_view_hi + 1'b1;
    hi_cand[HI_ZERO] = '0;
    hi_cand[HI_ONE] = HALF_W'(1'b1);

    cand_frontier[BOUND_E] = o_base.frontier;
    cand_frontier[BOUND_H] = o_base.high_mark;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      cand_frontier[BOUND_START+gap] = o_base.gaps[gap].start;
      cand_frontier[BOUND_END+gap]   = o_base.gaps[gap].end_seq;
    end
    cand_frontier[CAND_S]     = i_ahead_pkt.seq;
    cand_frontier[CAND_END]   = i_ahead_prep.end_seq;
    cand_frontier[CAND_FIRST] = SEQ_W'(i_ahead_pkt.cfg.first_seq);
    cand_frontier[CAND_OWN]   = SEQ_W'(o_pkt.cfg.first_seq);
    for (int hi = 0; hi < NUM_HI; hi++) begin
      cand_frontier[CAND_S_HI+hi]   = {hi_cand[hi], i_ahead_pkt.seq[HALF_W-1:0]};
      cand_frontier[CAND_END_HI+hi] = {hi_cand[hi], i_ahead_prep.end_seq[HALF_W-1:0]};
    end
    cand_frontier[CAND_COVER] = i_ahead_prep.cover_seq;
  end

  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_cand
    dfh_seq_compare u_compare (
        .i_narrow (narrow_r),
        .i_first  (o_pkt.seq),
        .i_end    (end_r),
        .i_bound  (cand_frontier[cand]),
        .i_max_gap(o_pkt.cfg.max_gap),
        .o_cmp    (o_prep.cmp[cand])
    );
  end

  // a is fresh when b's time minus a's time is below the staleness, and a's time may
  // also lie after b's. The words are compared apart so that no carry chain spans
  // more than one word: b_lo + ~a_lo + ~staleness + 2, summed in carry-save form,
  // stays below 2^32, or below 2^33 when the low word did not wrap.
  function automatic logic a_fresh(input logic [TIME_W-1:0] b_time, input logic [TIME_W-1:0] a_time,
                                   input logic [31:0] staleness);
    logic [HALF_W-1:0] b_hi;
    logic [HALF_W-1:0] a_hi;
    logic [HALF_W-1:0] b_lo;
    logic [HALF_W-1:0] a_lo;
    logic [FRESH_SUM_W-1:0] b_word;
    logic [FRESH_SUM_W-1:0] a_word;
    logic [FRESH_SUM_W-1:0] stale_word;
    logic [FRESH_SUM_W-1:0] sum;
    logic [FRESH_SUM_W-1:0] carry;
    logic [FRESH_SUM_W-1:0] step_sum;
    logic [FRESH_SUM_W-1:0] step_carry;
    logic [FRESH_SUM_W-1:0] total;
    logic behind;
    logic near;
    logic low_below;
    {b_hi, b_lo} = b_time;
    {a_hi, a_lo} = a_time;
    behind = (b_hi < a_hi) || ((b_hi == a_hi) && (b_lo < a_lo));
    near = (b_lo < a_lo) ? next_word(b_hi, a_hi) : (b_hi == a_hi);

    b_word = {2'b00, b_lo};
    a_word = {2'b00, ~a_lo};
    stale_word = {2'b00, ~staleness};
    sum = b_word ^ a_word ^ stale_word;
    carry = ((b_word & a_word) | (b_word & stale_word) | (a_word & stale_word)) << 1;
    step_sum = sum ^ carry ^ FRESH_SUM_W'(2);
    step_carry = ((sum & carry) | (sum & FRESH_SUM_W'(2)) | (carry & FRESH_SUM_W'(2))) << 1;
    total = step_sum + step_carry;
    low_below = (b_lo >= a_lo) ? !total[HALF_W+1] : (total[HALF_W+1:HALF_W] == '0);
    return behind || (near && low_below);
  endfunction

  // held cells, late only upward because freed counts can only be late
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      watermark_r <= '0;
    end else begin
      watermark_r <= (i_watermark > WATERMARK_CAP) ? WATERMARK_CAP : i_watermark;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_total_r <= '0;
    end else if (i_cell_take) begin
      reserved_total_r <= reserved_total_r + CELL_COUNT_W'(i_ahead_prep.need);
    end
  end

  assign held_cells = o_base.reserved - freed_r;
  assign held_total = reserved_total_r - freed_total_r;

  // Pops reported after the stage-0 read are counted here and in stage 3. Each is counted once
  // and only after it has happened, so the queue can look fuller than it is but never emptier.
  assign pops = pop_r + APPEND_W'(i_pop_valid && (i_pop_channel == o_pkt.channel));

  function automatic logic fits(input logic [CELL_COUNT_W-1:0] held, input logic [NEED_W-1:0] need,
                                input logic [NEED_W-1:0] extra, input logic [13:0] limit);
    logic [ROOM_W-1:0] total;
    total = ROOM_W'(held) + ROOM_W'(need) + ROOM_W'(extra);
    return total <= ROOM_W'(limit);
  endfunction

  always_comb begin
    o_prep.narrow = narrow_r;
    o_prep.need = need_r;
    o_prep.queue_empty = (o_base.appends == pops);
    o_prep.queue_one = (o_base.appends == pops + 1'b1);
    o_prep.quota_base = fits(held_cells, need_r, '0, o_pkt.cfg.quota_cells);
    o_prep.quota_ahead = fits(held_cells, need_r, i_ahead_prep.need, o_pkt.cfg.quota_cells);
    o_prep.room_base = fits(held_total, need_r, '0, watermark_r);
    o_prep.room_ahead = fits(held_total, need_r, i_ahead_prep.need, watermark_r);
    o_prep.end_seq = end_r;
    o_prep.end_wrap = (end_r[HALF_W-1:0] < o_pkt.seq[HALF_W-1:0]);
    o_prep.same_ahead = same_r && i_ahead_valid;
    o_prep.id_current = (o_pkt.session_id == o_base.current_id);
    o_prep.id_previous = (o_pkt.session_id == o_base.previous_id);
    o_prep.id_ahead = (o_pkt.session_id == i_ahead_pkt.session_id);
    o_prep.fresh_base = a_fresh(o_pkt.timestamp, o_base.last_a_ns, o_pkt.cfg.staleness_ns);
    o_prep.fresh_ahead = a_fresh(o_pkt.timestamp, i_ahead_pkt.timestamp, o_pkt.cfg.staleness_ns);

    // high words of the row's bounds against its frontier, for a 4-byte packet
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      o_prep.hi_same[bound] =
          cand_frontier[bound][SEQ_W-1:HALF_W] == o_base.frontier[SEQ_W-1:HALF_W];
      o_prep.hi_next[bound] =
          next_word(cand_frontier[bound][SEQ_W-1:HALF_W], o_base.frontier[SEQ_W-1:HALF_W]);
    end
  end

  // snapshot cover C = L + 1, the packet's own at a begin flag, else the stored one or the one
  // that a begin packet one stage ahead may store, and C against every candidate bound
  assign ahead_cover = same_r && i_ahead_valid && (i_ahead_pkt.kind == EVENT_NONE) &&
      (i_ahead_pkt.line == LINE_SNAPSHOT) && i_ahead_pkt.snap_begin && !i_ahead_pkt.malformed &&
      i_ahead_pkt.cfg.enable && (i_ahead_pkt.cfg.recovery_mode == RECOVERY_SNAPSHOT);

  always_comb begin
    if (o_pkt.snap_begin) begin
      o_prep.cover_seq = own_cover_r;
    end else if (ahead_cover) begin
      o_prep.cover_seq = i_ahead_prep.cover_seq;
    end else begin
      o_prep.cover_seq = o_base.snap_cover;
    end
    o_prep.cover_ahead = !o_pkt.snap_begin && ahead_cover;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      o_prep.cover_le[cand] = wide_le(o_prep.cover_seq, cand_frontier[cand]);
      o_prep.cover_lt[cand] = wide_lt(o_prep.cover_seq, cand_frontier[cand]);
    end
  end

`ifndef SYNTHESIS
  // the word-wise cover compares agree with full-width ones
  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_cover_check
    property p_cover_words;
      @(posedge i_clk) disable iff (!i_rst_n)
      o_valid |-> (o_prep.cover_le[cand] == (o_prep.cover_seq <= cand_frontier[cand])) &&
          (o_prep.cover_lt[cand] == (o_prep.cover_seq < cand_frontier[cand]));
    endproperty
    a_cover_words :
    assert property (p_cover_words);
  end
`endif

endmodule
