module dfh_seq
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // packets and events
    input logic     i_pkt_valid,
    input seq_pkt_t i_pkt,

    // decisions to the ports, in pipeline order
    output logic           o_dec_valid,
    output port_decision_t o_dec,

    // delivery-order entries to dfh_out, in pipeline order
    output logic       o_dlv_valid,
    output dlv_entry_t o_dlv,

    // counter row updates
    output logic       o_cnt_valid,
    output cnt_event_t o_cnt,

    // answer to a status read event
    output logic         o_status_valid,
    output chan_status_t o_status,

    // a channel halted on a session change
    output logic                 o_halt_valid,
    output logic [CHANNEL_W-1:0] o_halt_channel,

    input logic [13:0] i_watermark,

    // offers, taken in the decision cycle
    input  logic                 i_cell_valid,
    input  logic [   CELL_W-1:0] i_cell,
    output logic                 o_cell_take,
    input  logic                 i_rec_valid,
    input  logic [GAP_REC_W-1:0] i_rec,
    input  logic [    TAG_W-1:0] i_rec_tag,
    output logic                 o_rec_take,
    input  logic                 i_ctrl_valid,
    input  logic [   CTRL_W-1:0] i_ctrl,
    output logic                 o_ctrl_take,

    // dfh_gap reads, address in stage 0 and data in stage 1
    output logic                    o_gap_rd_valid,
    output logic [   CHANNEL_W-1:0] o_gap_rd_channel,
    input  logic [    APPEND_W-1:0] i_pop_count,
    input  logic [CELL_COUNT_W-1:0] i_freed_cells,
    input  logic [CELL_COUNT_W-1:0] i_freed_total,

    // pops from dfh_gap, one cycle after the pop
    input logic                 i_pop_valid,
    input logic [CHANNEL_W-1:0] i_pop_channel,

    // to dfh_gap, dfh_buf and dfh_rcv, in pipeline order with o_dec
    output logic                          o_gap_cmd_valid,
    output gap_cmd_t                      o_gap_cmd,
    output logic                          o_hold_valid,
    output hold_entry_t                   o_hold,
    output logic        [GAP_UPDATES-1:0] o_gap_upd_valid,
    output gap_update_t [GAP_UPDATES-1:0] o_gap_upd
);

  localparam logic [CHANNEL_W-1:0] LAST_CHANNEL = CHANNEL_W'(NUM_CHANNELS - 1);
  localparam int FRESH_SUM_W = HALF_W + 2;
  localparam int ROOM_W = CELL_COUNT_W + 1;
  localparam logic [13:0] WATERMARK_CAP = 14'(NUM_CELLS - 8);
  localparam int NUM_TERMS = 2 * GAP_CMD_UOPS + 3;
  localparam int NUM_NODES = 3 * NUM_TERMS - 4;

  // initialization walk
  logic                              init_active_r;
  logic           [   CHANNEL_W-1:0] init_addr_r;

  // state ram
  logic                              ram_wr_en;
  logic           [   CHANNEL_W-1:0] ram_wr_addr;
  seq_row_t                          ram_wr_data;
  seq_row_t                          ram_rd_data;

  // stage 1, ram read and forwarding from written rows
  logic                              s1_valid_r;
  seq_pkt_t                          s1_pkt_r;
  logic                              s1_narrow_r;
  logic           [       SEQ_W-1:0] s1_end_r;
  logic           [      NEED_W-1:0] s1_need_r;
  seq_row_t                          s1_row;
  logic                              s1_match_d_r;
  logic                              s1_match_t_r;
  logic                              s1_match_h1_r;
  logic                              s1_same_r;
  logic           [       SEQ_W-1:0] s1_last_plus_r;
  logic                              s1_last_carry_r;
  logic           [      HALF_W-1:0] s1_last_lo;
  logic                              s1_last_sign;
  logic                              s1_last_wrap;
  logic                              s1_last_differs;
  logic                              s1_last_tie;
  logic                              s1_last_ahead;
  logic                              s1_last_behind;
  logic                              s1_last_forward;
  logic                              s1_last_up;
  logic                              s1_last_down;
  logic                              s1_hi_inc;
  logic                              s1_hi_dec;
  logic                              s1_hi_same;
  logic           [      HALF_W-1:0] s1_frontier_lo;
  logic           [      HALF_W-1:0] s1_frontier_hi;
  logic           [      HALF_W-1:0] s1_cover_hi;
  logic           [       SEQ_W-1:0] s1_own_cover;

  // stage 2, compares
  logic                              s2_valid_r;
  seq_pkt_t                          s2_pkt_r;
  logic                              s2_narrow_r;
  logic           [       SEQ_W-1:0] s2_end_r;
  logic           [      NEED_W-1:0] s2_need_r;
  logic           [    APPEND_W-1:0] s2_pop_r;
  logic           [    APPEND_W-1:0] s2_pops;
  logic           [CELL_COUNT_W-1:0] s2_freed_r;
  logic           [CELL_COUNT_W-1:0] s2_freed_total_r;
  logic           [CELL_COUNT_W-1:0] reserved_total_r;
  logic           [            13:0] watermark_r;
  logic           [CELL_COUNT_W-1:0] held_cells;
  logic           [CELL_COUNT_W-1:0] held_total;
  seq_row_t                          s2_row_r;
  logic                              s2_match_d_r;
  logic                              s2_same_r;
  logic           [       SEQ_W-1:0] s2_own_cover_r;
  logic                              s2_ahead_cover;
  seq_core_t                         s2_base;
  seq_prep_t                         s2_prep;
  logic           [       SEQ_W-1:0] cand_frontier    [NUM_CANDS];
  logic           [      HALF_W-1:0] ahead_view_hi;
  logic           [      HALF_W-1:0] hi_cand          [   NUM_HI];

  // stage 3, decision
  logic                              s3_valid_r;
  seq_pkt_t                          s3_pkt_r;
  seq_prep_t                         s3_prep_r;
  seq_prep_t                         s3_prep;
  seq_core_t                         s3_base_r;
  seq_line_t                         s3_line_r;
  logic                              s4_match_t;
  logic                              s4_match_h1;
  logic                              s4_match_h2;
  seq_core_t                         s3_core;
  seq_outcome_t                      s3_outcome;
  logic           [       SEQ_W-1:0] s3_first_seq;
  logic                              s3_line_update;
  logic                              s3_status;
  logic                              s3_dec_valid;
  port_decision_t                    s3_dec;
  logic                              s3_dlv_valid;
  dlv_entry_t                        s3_dlv;
  logic                              s3_cnt_valid;
  cnt_event_t                        s3_cnt;
  logic                              s3_halt;
  seq_gap_out_t                      s3_gap;
  logic                              cell_take;
  logic                              rec_take;
  logic                              ctrl_take;

  // stage 3 again, for the offer takes alone
  seq_pkt_t                          take_pkt_r;
  seq_prep_t                         take_prep_r;
  seq_prep_t                         take_prep;
  seq_core_t                         take_base_r;
  seq_core_t                         take_core_r;
  seq_outcome_t                      take_outcome_r;
  seq_core_t                         take_core;
  seq_outcome_t                      take_outcome;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [       SEQ_W-1:0] take_first_seq;
  logic                              take_line_update;
  logic                              take_status;
  logic                              take_dec_valid;
  port_decision_t                    take_dec;
  logic                              take_dlv_valid;
  dlv_entry_t                        take_dlv;
  logic                              take_cnt_valid;
  cnt_event_t                        take_cnt;
  logic                              take_halt;
  seq_gap_out_t                      take_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  // decision results, which are also the forwarding source for the next stages
  logic                              d_valid_r;
  logic                              d_hit_r;
  seq_core_t                         d_core_r;
  seq_outcome_t                      d_outcome_r;

  // stage 4, skew sample and row assembly
  logic           [   CHANNEL_W-1:0] s4_channel_r;
  event_kind_e                       s4_kind_r;
  line_e                             s4_pkt_line_r;
  logic                              s4_enable_r;
  seq_line_t                         s4_line_r;
  logic                              s4_match_t_r;
  logic                              s4_match_h1_r;
  logic                              s4_match_h2_r;
  logic           [       SEQ_W-1:0] s4_first_seq_r;
  logic                              s4_line_update_r;
  logic                              s4_status_r;
  logic                              s4_dec_valid_r;
  port_decision_t                    s4_dec_r;
  logic                              s4_dlv_valid_r;
  dlv_entry_t                        s4_dlv_r;
  logic                              s4_cnt_valid_r;
  cnt_event_t                        s4_cnt_r;
  logic                              s4_halt_r;
  seq_gap_out_t                      s4_gap_r;
  gap_cmd_t                          s4_cmd;
  hold_entry_t                       s4_hold;
  dlv_entry_t                        s4_dlv;
  cnt_event_t                        s4_cnt;
  logic           [     COUNT_W-1:0] s4_kept_count;
  seq_line_t                         s4_line;
  seq_line_t                         s4_line_nxt;
  seq_row_t                          s4_row;

  // lost count in carry-save form
  logic                              lost_entry;
  logic           [       SEQ_W-1:0] lost_term        [NUM_TERMS];
  logic           [       SEQ_W-1:0] lost_tree        [NUM_NODES];

  // rows on their way into the ram, newest first
  logic                              t_valid_r;
  logic           [   CHANNEL_W-1:0] t_channel_r;
  seq_row_t                          t_row_r;
  logic                              h1_valid_r;
  logic           [   CHANNEL_W-1:0] h1_channel_r;
  seq_row_t                          h1_row_r;
  seq_line_t                         h2_line_r;

  // initialization walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_addr_r   <= '0;
    end else if (init_active_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == LAST_CHANNEL) begin
        init_active_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_active_r;

  // state ram
  always_comb begin
    if (init_active_r) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = init_addr_r;
      ram_wr_data = '0;
    end else begin
      ram_wr_en   = t_valid_r;
      ram_wr_addr = t_channel_r;
      ram_wr_data = t_row_r;
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ROW_STATE_W),
      .LANES(1)
  ) u_state (
      .i_clk     (i_clk),
      .i_wr_en   (ram_wr_en),
      .i_wr_addr (ram_wr_addr),
      .i_wr_data (ram_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_pkt_valid),
      .i_rd_addr (i_pkt.channel),
      .o_rd_data (ram_rd_data)
  );

  // stage 0, packet-only arithmetic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_pkt_valid;
    end
  end

  // forwarding matches are found a stage early so that every row mux is driven from a flop
  always_ff @(posedge i_clk) begin
    s1_match_d_r  <= s3_valid_r && s3_pkt_r.hit && (s3_pkt_r.channel == i_pkt.channel);
    s1_match_t_r  <= d_valid_r && d_hit_r && (s4_channel_r == i_pkt.channel);
    s1_match_h1_r <= t_valid_r && (t_channel_r == i_pkt.channel);
    s1_same_r     <= s1_valid_r && s1_pkt_r.hit && (s1_pkt_r.channel == i_pkt.channel);
  end

  always_ff @(posedge i_clk) begin
    s1_pkt_r <= i_pkt;
    s1_narrow_r <= !i_pkt.seq_64;
    s1_end_r <= i_pkt.seq + (i_pkt.heartbeat ? SEQ_W'(0) : SEQ_W'(i_pkt.count));
    s1_need_r <= NEED_W'((LEN_W'(ITEM_HEADER_BYTES + CELL_BYTES - 1) + i_pkt.payload_len) >> 8);
    s1_last_plus_r <= wide_add(i_pkt.last_applied, SEQ_W'(1));
    s1_last_carry_r <= &i_pkt.last_applied[HALF_W-1:0];
  end

  // pop and freed counts of the packet's channel
  assign o_gap_rd_valid   = i_pkt_valid;
  assign o_gap_rd_channel = i_pkt.channel;

  // stage 1, forward rows that the read missed
  always_comb begin
    s1_row = ram_rd_data;

    if (s1_match_h1_r) begin
      s1_row = h1_row_r;
    end
    if (s1_match_t_r) begin
      s1_row = t_row_r;
    end
    if (s1_match_d_r) begin
      s1_row.core = d_core_r;
    end
  end

  // A 4-byte last-applied sequence is widened here against E as read, which lacks the two
  // decisions still ahead in stages 2 and 3. They would have to move E by about 2^31 to change it.
  always_comb begin
    s1_frontier_lo = s1_row.core.frontier[HALF_W-1:0];
    s1_frontier_hi = s1_row.core.frontier[SEQ_W-1:HALF_W];
    s1_last_lo = s1_pkt_r.last_applied[HALF_W-1:0];
    s1_last_wrap = (s1_last_lo < s1_frontier_lo);
    s1_last_sign = s1_last_lo[HALF_W-1] ^ s1_frontier_lo[HALF_W-1] ^
        (s1_last_lo[HALF_W-2:0] < s1_frontier_lo[HALF_W-2:0]);
    s1_last_differs = (s1_last_lo != s1_frontier_lo);
    s1_last_tie = ((s1_last_lo ^ s1_frontier_lo) == {1'b1, {(HALF_W - 1) {1'b0}}});
    s1_last_ahead = s1_last_differs && (!s1_last_sign || s1_last_tie);
    s1_last_behind = s1_last_sign && !s1_last_tie;
    s1_last_forward = s1_last_ahead || (s1_last_behind && (s1_frontier_hi == '0) && !s1_last_wrap);
    s1_last_up = s1_last_ahead && s1_last_wrap;
    s1_last_down = !s1_last_forward && !s1_last_wrap && s1_last_differs;

    // high word of L + 1, where the carry of the low word cannot meet a wrap upward
    s1_hi_inc = s1_last_up || (!s1_last_down && s1_last_carry_r);
    s1_hi_dec = s1_last_down && !s1_last_carry_r;
    s1_hi_same = !s1_hi_inc && !s1_hi_dec;
    s1_cover_hi = ({HALF_W{s1_hi_inc}} & (s1_frontier_hi + 1'b1)) |
        ({HALF_W{s1_hi_dec}} & (s1_frontier_hi - 1'b1)) | ({HALF_W{s1_hi_same}} & s1_frontier_hi);

    s1_own_cover = s1_pkt_r.seq_64 ? s1_last_plus_r : {s1_cover_hi, s1_last_plus_r[HALF_W-1:0]};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_pkt_r    <= s1_pkt_r;
    s2_narrow_r <= s1_narrow_r;
    s2_end_r    <= s1_end_r;
    s2_need_r   <= s1_need_r;
    s2_pop_r    <= i_pop_count + APPEND_W'(i_pop_valid && (i_pop_channel == s1_pkt_r.channel));
    s2_freed_r  <= i_freed_cells;
    s2_freed_total_r <= i_freed_total;
    s2_row_r    <= s1_row;
    s2_match_d_r <= s3_valid_r && s3_pkt_r.hit && (s3_pkt_r.channel == s1_pkt_r.channel);
    s2_same_r   <= s1_same_r;
    s2_own_cover_r <= s1_own_cover;
  end

  // stage 2, every subtraction and wide compare of the decision
  always_comb begin
    s2_base = s2_row_r.core;
    if (s2_match_d_r) begin
      s2_base = d_core_r;
    end
  end

  // the range of a 4-byte packet one stage ahead gets its high word only in its own
  // decision, so the packet behind it is compared against every high word that
  // decision can pick
  assign ahead_view_hi = s3_prep_r.same_ahead ? d_core_r.frontier[SEQ_W-1:HALF_W] :
      s3_base_r.frontier[SEQ_W-1:HALF_W];

  always_comb begin
    hi_cand[HI_DEC] = ahead_view_hi - 1'b1;
    hi_cand[HI_SAME] = ahead_view_hi;
    hi_cand[HI_INC] = ahead_view_hi + 1'b1;
    hi_cand[HI_ZERO] = '0;
    hi_cand[HI_ONE] = HALF_W'(1'b1);

    cand_frontier[BOUND_E] = s2_base.frontier;
    cand_frontier[BOUND_H] = s2_base.high_mark;
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      cand_frontier[BOUND_START+gap] = s2_base.gaps[gap].start;
      cand_frontier[BOUND_END+gap]   = s2_base.gaps[gap].end_seq;
    end
    cand_frontier[CAND_S]     = s3_pkt_r.seq;
    cand_frontier[CAND_END]   = s3_prep_r.end_seq;
    cand_frontier[CAND_FIRST] = SEQ_W'(s3_pkt_r.cfg.first_seq);
    cand_frontier[CAND_OWN]   = SEQ_W'(s2_pkt_r.cfg.first_seq);
    for (int hi = 0; hi < NUM_HI; hi++) begin
      cand_frontier[CAND_S_HI+hi]   = {hi_cand[hi], s3_pkt_r.seq[HALF_W-1:0]};
      cand_frontier[CAND_END_HI+hi] = {hi_cand[hi], s3_prep_r.end_seq[HALF_W-1:0]};
    end
    cand_frontier[CAND_COVER] = s3_prep_r.cover_seq;
  end

  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_cand
    dfh_seq_compare u_compare (
        .i_narrow (s2_narrow_r),
        .i_first  (s2_pkt_r.seq),
        .i_end    (s2_end_r),
        .i_bound  (cand_frontier[cand]),
        .i_max_gap(s2_pkt_r.cfg.max_gap),
        .o_cmp    (s2_prep.cmp[cand])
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

  assign held_cells = s2_base.reserved - s2_freed_r;
  assign held_total = reserved_total_r - s2_freed_total_r;

  // Pops reported after the stage-0 read are counted here and in stage 3. Each is counted once
  // and only after it has happened, so the queue can look fuller than it is but never emptier.
  assign s2_pops = s2_pop_r + APPEND_W'(i_pop_valid && (i_pop_channel == s2_pkt_r.channel));

  function automatic logic fits(input logic [CELL_COUNT_W-1:0] held, input logic [NEED_W-1:0] need,
                                input logic [NEED_W-1:0] extra, input logic [13:0] limit);
    logic [ROOM_W-1:0] total;
    total = ROOM_W'(held) + ROOM_W'(need) + ROOM_W'(extra);
    return total <= ROOM_W'(limit);
  endfunction

  always_comb begin
    s2_prep.narrow = s2_narrow_r;
    s2_prep.need = s2_need_r;
    s2_prep.queue_empty = (s2_base.appends == s2_pops);
    s2_prep.queue_one = (s2_base.appends == s2_pops + 1'b1);
    s2_prep.quota_base = fits(held_cells, s2_need_r, '0, s2_pkt_r.cfg.quota_cells);
    s2_prep.quota_ahead = fits(held_cells, s2_need_r, s3_prep_r.need, s2_pkt_r.cfg.quota_cells);
    s2_prep.room_base = fits(held_total, s2_need_r, '0, watermark_r);
    s2_prep.room_ahead = fits(held_total, s2_need_r, s3_prep_r.need, watermark_r);
    s2_prep.end_seq = s2_end_r;
    s2_prep.end_wrap = (s2_end_r[HALF_W-1:0] < s2_pkt_r.seq[HALF_W-1:0]);
    s2_prep.same_ahead = s2_same_r && s3_valid_r;
    s2_prep.id_current = (s2_pkt_r.session_id == s2_base.current_id);
    s2_prep.id_previous = (s2_pkt_r.session_id == s2_base.previous_id);
    s2_prep.id_ahead = (s2_pkt_r.session_id == s3_pkt_r.session_id);
    s2_prep.fresh_base = a_fresh(s2_pkt_r.timestamp, s2_base.last_a_ns, s2_pkt_r.cfg.staleness_ns);
    s2_prep.fresh_ahead =
        a_fresh(s2_pkt_r.timestamp, s3_pkt_r.timestamp, s2_pkt_r.cfg.staleness_ns);

    // high words of the row's bounds against its frontier, for a 4-byte packet
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      s2_prep.hi_same[bound] =
          cand_frontier[bound][SEQ_W-1:HALF_W] == s2_base.frontier[SEQ_W-1:HALF_W];
      s2_prep.hi_next[bound] =
          next_word(cand_frontier[bound][SEQ_W-1:HALF_W], s2_base.frontier[SEQ_W-1:HALF_W]);
    end
  end

  // snapshot cover C = L + 1, the packet's own at a begin flag, else the stored one or the one
  // that a begin packet one stage ahead may store, and C against every candidate bound
  assign s2_ahead_cover = s2_same_r && s3_valid_r && (s3_pkt_r.kind == EVENT_NONE) &&
      (s3_pkt_r.line == LINE_SNAPSHOT) && s3_pkt_r.snap_begin && !s3_pkt_r.malformed &&
      s3_pkt_r.cfg.enable && (s3_pkt_r.cfg.recovery_mode == RECOVERY_SNAPSHOT);

  always_comb begin
    if (s2_pkt_r.snap_begin) begin
      s2_prep.cover_seq = s2_own_cover_r;
    end else if (s2_ahead_cover) begin
      s2_prep.cover_seq = s3_prep_r.cover_seq;
    end else begin
      s2_prep.cover_seq = s2_base.snap_cover;
    end
    s2_prep.cover_ahead = !s2_pkt_r.snap_begin && s2_ahead_cover;
    for (int cand = 0; cand < NUM_CANDS; cand++) begin
      s2_prep.cover_le[cand] = wide_le(s2_prep.cover_seq, cand_frontier[cand]);
      s2_prep.cover_lt[cand] = wide_lt(s2_prep.cover_seq, cand_frontier[cand]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s3_pkt_r  <= s2_pkt_r;
    s3_prep_r <= s2_prep;
    s3_base_r <= s2_base;
    s3_line_r <= s2_row_r.line;
  end

  // stage 3, the decision selects among compare results
  always_comb begin
    s3_prep = s3_prep_r;
    s3_prep.queue_empty = s3_prep_r.queue_empty ||
        (s3_prep_r.queue_one && i_pop_valid && (i_pop_channel == s3_pkt_r.channel));
  end

  dfh_seq_decide u_decide (
      .i_valid        (s3_valid_r),
      .i_pkt          (s3_pkt_r),
      .i_prep         (s3_prep),
      .i_base         (s3_base_r),
      .i_ahead_core   (d_core_r),
      .i_ahead_outcome(d_outcome_r),
      .i_cell_valid   (i_cell_valid),
      .i_cell         (i_cell),
      .i_rec_valid    (i_rec_valid),
      .i_rec          (i_rec),
      .i_rec_tag      (i_rec_tag),
      .i_ctrl_valid   (i_ctrl_valid),
      .i_ctrl         (i_ctrl),
      .o_cell_take    (cell_take),
      .o_rec_take     (rec_take),
      .o_ctrl_take    (ctrl_take),
      .o_core         (s3_core),
      .o_outcome      (s3_outcome),
      .o_first_seq    (s3_first_seq),
      .o_line_update  (s3_line_update),
      .o_status       (s3_status),
      .o_dec_valid    (s3_dec_valid),
      .o_dec          (s3_dec),
      .o_dlv_valid    (s3_dlv_valid),
      .o_dlv          (s3_dlv),
      .o_cnt_valid    (s3_cnt_valid),
      .o_cnt          (s3_cnt),
      .o_halt         (s3_halt),
      .o_gap          (s3_gap)
  );

  // The takes leave the unit in the decision cycle, and the decision signals that
  // select the next row have hundreds of loads each. A second decision from its own
  // copies of the stage-3 flops drives the takes and the outcome alone, so they do
  // not wait behind that buffering. The copies are reset, which keeps synthesis from
  // merging them with the originals.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_pkt_r     <= '0;
      take_prep_r    <= '0;
      take_base_r    <= '0;
      take_core_r    <= '0;
      take_outcome_r <= '0;
    end else begin
      take_pkt_r     <= s2_pkt_r;
      take_prep_r    <= s2_prep;
      take_base_r    <= s2_base;
      take_core_r    <= s3_core;
      take_outcome_r <= take_outcome;
    end
  end

  always_comb begin
    take_prep = take_prep_r;
    take_prep.queue_empty = take_prep_r.queue_empty ||
        (take_prep_r.queue_one && i_pop_valid && (i_pop_channel == take_pkt_r.channel));
  end

  dfh_seq_decide u_decide_take (
      .i_valid        (s3_valid_r),
      .i_pkt          (take_pkt_r),
      .i_prep         (take_prep),
      .i_base         (take_base_r),
      .i_ahead_core   (take_core_r),
      .i_ahead_outcome(take_outcome_r),
      .i_cell_valid   (i_cell_valid),
      .i_cell         (i_cell),
      .i_rec_valid    (i_rec_valid),
      .i_rec          (i_rec),
      .i_rec_tag      (i_rec_tag),
      .i_ctrl_valid   (i_ctrl_valid),
      .i_ctrl         (i_ctrl),
      .o_cell_take    (o_cell_take),
      .o_rec_take     (o_rec_take),
      .o_ctrl_take    (o_ctrl_take),
      .o_core         (take_core),
      .o_outcome      (take_outcome),
      .o_first_seq    (take_first_seq),
      .o_line_update  (take_line_update),
      .o_status       (take_status),
      .o_dec_valid    (take_dec_valid),
      .o_dec          (take_dec),
      .o_dlv_valid    (take_dlv_valid),
      .o_dlv          (take_dlv),
      .o_cnt_valid    (take_cnt_valid),
      .o_cnt          (take_cnt),
      .o_halt         (take_halt),
      .o_gap          (take_gap)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_total_r <= '0;
    end else if (o_cell_take) begin
      reserved_total_r <= reserved_total_r + CELL_COUNT_W'(s3_prep_r.need);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r        <= 1'b0;
      d_hit_r          <= 1'b0;
      s4_line_update_r <= 1'b0;
      s4_status_r      <= 1'b0;
      s4_dec_valid_r   <= 1'b0;
      s4_dlv_valid_r   <= 1'b0;
      s4_cnt_valid_r   <= 1'b0;
      s4_halt_r        <= 1'b0;
      s4_gap_r         <= '0;
    end else begin
      d_valid_r        <= s3_valid_r;
      d_hit_r          <= s3_pkt_r.hit;
      s4_line_update_r <= s3_line_update;
      s4_status_r      <= s3_status;
      s4_dec_valid_r   <= s3_dec_valid;
      s4_dlv_valid_r   <= s3_dlv_valid;
      s4_cnt_valid_r   <= s3_cnt_valid;
      s4_halt_r        <= s3_halt;
      s4_gap_r         <= s3_gap;
    end
  end

  always_ff @(posedge i_clk) begin
    d_core_r       <= s3_core;
    d_outcome_r    <= take_outcome;
    s4_channel_r   <= s3_pkt_r.channel;
    s4_match_t_r   <= s4_match_t;
    s4_match_h1_r  <= s4_match_h1;
    s4_match_h2_r  <= s4_match_h2;
    s4_kind_r      <= s3_pkt_r.kind;
    s4_pkt_line_r  <= s3_pkt_r.line;
    s4_enable_r    <= s3_pkt_r.cfg.enable;
    s4_line_r      <= s3_line_r;
    s4_first_seq_r <= s3_first_seq;
    s4_dec_r       <= s3_dec;
    s4_dlv_r       <= s3_dlv;
    s4_cnt_r       <= s3_cnt;
  end

  assign s4_match_t  = d_valid_r && d_hit_r && (s4_channel_r == s3_pkt_r.channel);
  assign s4_match_h1 = t_valid_r && (t_channel_r == s3_pkt_r.channel);
  assign s4_match_h2 = h1_valid_r && (h1_channel_r == s3_pkt_r.channel);

  // stage 4, line fields from the three newest rows, then the skew sample
  always_comb begin
    s4_line = s4_line_r;
    if (s4_match_h2_r) begin
      s4_line = h2_line_r;
    end
    if (s4_match_h1_r) begin
      s4_line = h1_row_r.line;
    end
    if (s4_match_t_r) begin
      s4_line = t_row_r.line;
    end
  end

  always_comb begin
    s4_line_nxt = s4_line;

    if (s4_line_update_r) begin
      if (s4_pkt_line_r == LINE_A) begin
        s4_line_nxt.last_a_seq = s4_first_seq_r;
        if (d_core_r.b_seen && (s4_line.last_b_seq == s4_first_seq_r)) begin
          s4_line_nxt.skew_ns = d_core_r.last_b_ns[SKEW_W-1:0] - d_core_r.last_a_ns[SKEW_W-1:0];
        end
      end else begin
        s4_line_nxt.last_b_seq = s4_first_seq_r;
        if (d_core_r.a_seen && (s4_line.last_a_seq == s4_first_seq_r)) begin
          s4_line_nxt.skew_ns = d_core_r.last_b_ns[SKEW_W-1:0] - d_core_r.last_a_ns[SKEW_W-1:0];
        end
      end
    end

    if (d_valid_r && (s4_kind_r == EVENT_CHANNEL_RESET)) begin
      s4_line_nxt = '0;
    end

    s4_row.core = d_core_r;
    s4_row.line = s4_line_nxt;
  end

  // range ends become counts, off the decision loop
  always_comb begin
    s4_kept_count = COUNT_W'(s4_gap_r.kept_end - s4_gap_r.kept_start);

    s4_cmd = s4_gap_r.cmd;
    for (int index = 0; index < GAP_CMD_UOPS; index++) begin
      if (s4_gap_r.cmd_range[index]) begin
        s4_cmd.uops[index].content.count =
            wide_sub(s4_gap_r.cmd.uops[index].content.count, s4_gap_r.cmd.uops[index].content.seq);
      end
    end

    s4_hold = s4_gap_r.hold;
    s4_hold.header.head_skip = COUNT_W'(s4_gap_r.kept_start - s4_gap_r.first_seq);
    s4_hold.header.count = s4_kept_count;

    s4_dlv = s4_dlv_r;
    if (s4_dlv_r.kind == ITEM_MARKER) begin
      s4_dlv.count = wide_sub(s4_dlv_r.count, s4_dlv_r.seq);
    end else if (s4_dlv_r.kind == ITEM_PACKET) begin
      s4_dlv.count = SEQ_W'(s4_kept_count);
      s4_dlv.head_skip = COUNT_W'(s4_gap_r.kept_start - s4_gap_r.first_seq);
      s4_dlv.lost_before = s4_gap_r.dlv_lost ? wide_sub(s4_dlv_r.seq, s4_dlv_r.lost_before) : '0;
    end
  end

  // The lost count sums up to seven ranges. Each range adds its end and the
  // complement of its start, and the terms are reduced in carry-save form, so only
  // one carry chain follows the subtractions.
  always_comb begin
    for (int index = 0; index < GAP_CMD_UOPS; index++) begin
      lost_term[2*index+1] = '0;
      lost_term[2*index+2] = '0;
      if (s4_gap_r.cmd_range[index]) begin
        lost_term[2*index+1] = s4_gap_r.cmd.uops[index].content.count;
        lost_term[2*index+2] = ~s4_gap_r.cmd.uops[index].content.seq;
      end
    end

    lost_entry = 1'b1;
    lost_term[NUM_TERMS-2] = '0;
    lost_term[NUM_TERMS-1] = '0;
    if (s4_dlv_valid_r && (s4_dlv_r.kind == ITEM_MARKER)) begin
      lost_term[NUM_TERMS-2] = s4_dlv_r.count;
      lost_term[NUM_TERMS-1] = ~s4_dlv_r.seq;
    end else if (s4_dlv_valid_r && (s4_dlv_r.kind == ITEM_PACKET) && s4_gap_r.dlv_lost) begin
      lost_term[NUM_TERMS-2] = s4_dlv_r.seq;
      lost_term[NUM_TERMS-1] = ~s4_dlv_r.lost_before;
    end else begin
      lost_entry = 1'b0;
    end

    // the ones that complete the negated starts
    lost_term[0] = SEQ_W'($countones({lost_entry, s4_gap_r.cmd_range}));

    // each step replaces three terms by their sum and carry words
    for (int index = 0; index < NUM_TERMS; index++) begin
      lost_tree[index] = lost_term[index];
    end
    for (int step = 0; step < NUM_TERMS - 2; step++) begin
      lost_tree[NUM_TERMS+2*step] = lost_tree[3*step] ^ lost_tree[3*step+1] ^ lost_tree[3*step+2];
      lost_tree[NUM_TERMS+2*step+1] = ((lost_tree[3*step] & lost_tree[3*step+1]) |
          (lost_tree[3*step] & lost_tree[3*step+2]) |
          (lost_tree[3*step+1] & lost_tree[3*step+2])) << 1;
    end

    s4_cnt = s4_cnt_r;
    s4_cnt.lost = wide_add(lost_tree[NUM_NODES-2], lost_tree[NUM_NODES-1]);
    if (s4_gap_r.kept_valid && (s4_pkt_line_r inside {LINE_RETRANS, LINE_SNAPSHOT})) begin
      s4_cnt.recovered = s4_kept_count;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      t_valid_r  <= 1'b0;
      h1_valid_r <= 1'b0;
    end else begin
      t_valid_r  <= d_valid_r && d_hit_r;
      h1_valid_r <= t_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    t_channel_r  <= s4_channel_r;
    t_row_r      <= s4_row;
    h1_channel_r <= t_channel_r;
    h1_row_r     <= t_row_r;
    h2_line_r    <= h1_row_r.line;
  end

  // outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid    <= 1'b0;
      o_dlv_valid    <= 1'b0;
      o_cnt_valid    <= 1'b0;
      o_status_valid <= 1'b0;
      o_halt_valid   <= 1'b0;
      o_gap_cmd_valid <= 1'b0;
      o_hold_valid   <= 1'b0;
      o_gap_upd_valid <= '0;
    end else begin
      o_dec_valid    <= s4_dec_valid_r;
      o_dlv_valid    <= s4_dlv_valid_r;
      o_cnt_valid    <= s4_cnt_valid_r;
      o_status_valid <= s4_status_r;
      o_halt_valid   <= s4_halt_r;
      o_gap_cmd_valid <= s4_gap_r.cmd_valid;
      o_hold_valid   <= s4_gap_r.hold_valid;
      o_gap_upd_valid <= s4_gap_r.upd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec                  <= s4_dec_r;
    o_dlv                  <= s4_dlv;
    o_cnt                  <= s4_cnt;
    o_gap_cmd              <= s4_cmd;
    o_hold                 <= s4_hold;
    o_gap_upd              <= s4_gap_r.upd;
    o_halt_channel         <= s4_channel_r;
    o_status.channel       <= s4_channel_r;
    o_status.frontier      <= s4_row.core.frontier;
    o_status.high_mark     <= s4_row.core.high_mark;
    o_status.skew_ns       <= s4_row.line.skew_ns;
    o_status.last_a_ns     <= s4_row.core.last_a_ns[31:0];
    o_status.last_b_ns     <= s4_row.core.last_b_ns[31:0];
    o_status.open_gaps     <= s4_row.core.open_gaps;
    o_status.session_valid <= s4_row.core.session_valid;
    o_status.quiesced      <= !s4_enable_r;
    o_status.halted        <= s4_row.core.halted;
    o_status.a_stale       <= s4_row.core.a_stale;
  end

`ifndef SYNTHESIS
  localparam int LATENCY = 5;

  logic [31:0] in_order_r;
  logic [ 3:0] since_reset_r;
  logic [31:0] out_order_r;
  logic [31:0] order_pipe_r  [LATENCY];

  // slot numbers travel with the pipeline to check the output order
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_order_r    <= '0;
      out_order_r   <= '0;
      since_reset_r <= '0;
    end else begin
      if (since_reset_r != '1) begin
        since_reset_r <= since_reset_r + 1'b1;
      end
      if (i_pkt_valid) begin
        in_order_r <= in_order_r + 1'b1;
      end
      if (o_dec_valid || o_dlv_valid || o_status_valid) begin
        out_order_r <= order_pipe_r[LATENCY-1] + 1'b1;
      end
    end
    order_pipe_r[0] <= in_order_r;
    for (int stage = 1; stage < LATENCY; stage++) begin
      order_pipe_r[stage] <= order_pipe_r[stage-1];
    end
  end

  property p_in_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_dec_valid || o_dlv_valid || o_status_valid) |-> (order_pipe_r[LATENCY-1] >= out_order_r);
  endproperty
  a_in_order :
  assert property (p_in_order);

  property p_one_decision;
    @(posedge i_clk) disable iff (!i_rst_n) (since_reset_r > 4'(LATENCY)) |-> o_dec_valid == $past(
        i_pkt_valid && (i_pkt.kind == EVENT_NONE), LATENCY
    );
  endproperty
  a_one_decision :
  assert property (p_one_decision);

  property p_one_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_dlv_valid && (since_reset_r > 4'(LATENCY))) |-> $past(
        i_pkt_valid, LATENCY
    );
  endproperty
  a_one_entry :
  assert property (p_one_entry);

  property p_frontier_monotonic;
    @(posedge i_clk) disable iff (!i_rst_n)
    (s3_valid_r && s3_pkt_r.hit && !s3_core.halted && s3_core.session_valid &&
        !s3_outcome.session_change && (s3_pkt_r.kind != EVENT_CHANNEL_RESET)) |->
        (s3_core.frontier >= (s3_prep_r.same_ahead ? d_core_r.frontier : s3_base_r.frontier));
  endproperty
  a_frontier_monotonic :
  assert property (p_frontier_monotonic);

  property p_known_events;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_valid |-> !(i_pkt.kind inside {EVENT_RESERVED_6, EVENT_RESERVED_7});
  endproperty
  a_known_events :
  assert property (p_known_events);

  property p_idle_during_init;
    @(posedge i_clk) disable iff (!i_rst_n) init_active_r |-> !i_pkt_valid;
  endproperty
  a_idle_during_init :
  assert property (p_idle_during_init);

  property p_message_count;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_pkt_valid && (i_pkt.kind == EVENT_NONE) && i_pkt.hit && !i_pkt.malformed &&
        !i_pkt.heartbeat) |-> (i_pkt.count != '0);
  endproperty
  a_message_count :
  assert property (p_message_count);

  // gaps lie in order between the frontier and the high mark, and only the bounds are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic gaps_in_order(input seq_core_t core);
    logic ordered;
    ordered = (core.open_gaps <= OPEN_GAPS_W'(GAPS_PER_CHANNEL));
    if (core.open_gaps == '0) begin
      ordered = ordered && (core.frontier == core.high_mark);
    end else begin
      ordered = ordered && (core.frontier == core.gaps[0].start);
    end
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (OPEN_GAPS_W'(gap) < core.open_gaps) begin
        ordered = ordered && (core.gaps[gap].start < core.gaps[gap].end_seq);
        if (OPEN_GAPS_W'(gap + 1) < core.open_gaps) begin
          ordered = ordered && (core.gaps[gap].end_seq <= core.gaps[gap+1].start);
        end else begin
          ordered = ordered && (core.gaps[gap].end_seq <= core.high_mark);
        end
      end
    end
    return ordered;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  property p_gaps_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> gaps_in_order(
        s3_core
    );
  endproperty
  a_gaps_in_order :
  assert property (p_gaps_in_order);

  property p_take_copy;
    @(posedge i_clk) disable iff (!i_rst_n)
    s3_valid_r |-> ({o_cell_take, o_rec_take, o_ctrl_take} == {cell_take, rec_take, ctrl_take}) &&
        (take_core == s3_core) && (take_outcome == s3_outcome);
  endproperty
  a_take_copy :
  assert property (p_take_copy);

  // the word-wise cover compares agree with full-width ones
  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_cover_check
    property p_cover_words;
      @(posedge i_clk) disable iff (!i_rst_n)
      s2_valid_r |-> (s2_prep.cover_le[cand] == (s2_prep.cover_seq <= cand_frontier[cand])) &&
          (s2_prep.cover_lt[cand] == (s2_prep.cover_seq < cand_frontier[cand]));
    endproperty
    a_cover_words :
    assert property (p_cover_words);
  end

  property p_cell_offer;
    @(posedge i_clk) disable iff (!i_rst_n) o_cell_take |-> i_cell_valid;
  endproperty
  a_cell_offer :
  assert property (p_cell_offer);

  property p_record_offer;
    @(posedge i_clk) disable iff (!i_rst_n) o_rec_take |-> i_rec_valid;
  endproperty
  a_record_offer :
  assert property (p_record_offer);

  property p_control_offer;
    @(posedge i_clk) disable iff (!i_rst_n) o_ctrl_take |-> i_ctrl_valid;
  endproperty
  a_control_offer :
  assert property (p_control_offer);

  property p_hold_entry;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_dec_valid && (o_dec.action == ACTION_HOLD)) == o_hold_valid;
  endproperty
  a_hold_entry :
  assert property (p_hold_entry);

  property p_hold_listed;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_hold_valid |-> (o_gap_cmd_valid && (o_gap_cmd.cells == CELL_COUNT_W'(o_hold.cells)));
  endproperty
  a_hold_listed :
  assert property (p_hold_listed);

  property p_held_not_delivered;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_hold_valid |-> !(o_dlv_valid && (o_dlv.kind == ITEM_PACKET));
  endproperty
  a_held_not_delivered :
  assert property (p_held_not_delivered);

  property p_step_count;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_gap_cmd_valid |-> ((o_gap_cmd.uop_count != '0) &&
                         (o_gap_cmd.uop_count <= GAP_UOP_COUNT_W'(GAP_CMD_UOPS)));
  endproperty
  a_step_count :
  assert property (p_step_count);

  property p_updates_packed;
    @(posedge i_clk) disable iff (!i_rst_n) (o_gap_upd_valid & (o_gap_upd_valid + 1'b1)) == '0;
  endproperty
  a_updates_packed :
  assert property (p_updates_packed);

  // snapshot packets move neither E nor H until the end flag
  property p_snapshot_keeps_bounds;
    @(posedge i_clk) disable iff (!i_rst_n)
    (s3_valid_r && (s3_pkt_r.kind == EVENT_NONE) && (s3_pkt_r.line == LINE_SNAPSHOT) &&
        !s3_pkt_r.snap_end) |->
        ((s3_core.frontier == (s3_prep_r.same_ahead ? d_core_r.frontier : s3_base_r.frontier)) &&
         (s3_core.high_mark == (s3_prep_r.same_ahead ? d_core_r.high_mark : s3_base_r.high_mark)));
  endproperty
  a_snapshot_keeps_bounds :
  assert property (p_snapshot_keeps_bounds);

  // snapshot messages leave whole, with nothing lost ahead of them
  property p_snapshot_whole;
    @(posedge i_clk) disable iff (!i_rst_n) (o_dlv_valid && o_dlv.flags[FLAG_SNAPSHOT]) |->
        ((o_dlv.kind == ITEM_PACKET) && (o_dlv.head_skip == '0) && (o_dlv.lost_before == '0));
  endproperty
  a_snapshot_whole :
  assert property (p_snapshot_whole);

  property p_snapshot_held_whole;
    @(posedge i_clk) disable iff (!i_rst_n) (o_hold_valid && o_hold.header.flags[FLAG_SNAPSHOT]) |->
        ((o_hold.header.head_skip == '0) && (o_gap_cmd.uops[0].op == GOP_APPEND) &&
         o_gap_cmd.uops[0].to_release);
  endproperty
  a_snapshot_held_whole :
  assert property (p_snapshot_held_whole);

  property p_single_entry_kind;
    @(posedge i_clk) disable iff (!i_rst_n) o_dlv_valid |-> (o_dlv.kind != ITEM_RESERVED);
  endproperty
  a_single_entry_kind :
  assert property (p_single_entry_kind);
`endif

endmodule
