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
    output logic [CHANNEL_W-1:0] o_halt_channel
);

  localparam logic [CHANNEL_W-1:0] LAST_CHANNEL = CHANNEL_W'(NUM_CHANNELS - 1);
  localparam int STALE_W = TIME_W + 2;

  // initialization walk
  logic                           init_active_r;
  logic           [CHANNEL_W-1:0] init_addr_r;

  // state ram
  logic                           ram_wr_en;
  logic           [CHANNEL_W-1:0] ram_wr_addr;
  seq_row_t                       ram_wr_data;
  seq_row_t                       ram_rd_data;

  // stage 1, ram read and forwarding from written rows
  logic                           s1_valid_r;
  seq_pkt_t                       s1_pkt_r;
  logic                           s1_narrow_r;
  logic           [  COUNT_W-1:0] s1_count_r;
  logic           [    SEQ_W-1:0] s1_end_r;
  seq_row_t                       s1_row;
  logic                           s1_match_d_r;
  logic                           s1_match_t_r;
  logic                           s1_match_h1_r;
  logic                           s1_same_r;

  // stage 2, compares
  logic                           s2_valid_r;
  seq_pkt_t                       s2_pkt_r;
  logic                           s2_narrow_r;
  logic           [  COUNT_W-1:0] s2_count_r;
  logic           [    SEQ_W-1:0] s2_end_r;
  seq_row_t                       s2_row_r;
  logic                           s2_match_d_r;
  logic                           s2_same_r;
  seq_core_t                      s2_base;
  seq_prep_t                      s2_prep;
  logic           [    SEQ_W-1:0] cand_frontier    [NUM_CANDS];
  logic                           cand_known       [NUM_CANDS];

  // stage 3, decision
  logic                           s3_valid_r;
  seq_pkt_t                       s3_pkt_r;
  seq_prep_t                      s3_prep_r;
  seq_core_t                      s3_base_r;
  seq_line_t                      s3_line_r;
  logic                           s4_match_t;
  logic                           s4_match_h1;
  logic                           s4_match_h2;
  seq_core_t                      s3_core;
  seq_outcome_t                   s3_outcome;
  logic           [    SEQ_W-1:0] s3_first_seq;
  logic                           s3_line_update;
  logic                           s3_status;
  logic                           s3_dec_valid;
  port_decision_t                 s3_dec;
  logic                           s3_dlv_valid;
  dlv_entry_t                     s3_dlv;
  logic                           s3_cnt_valid;
  cnt_event_t                     s3_cnt;
  logic                           s3_halt;

  // decision results, which are also the forwarding source for the next stages
  logic                           d_valid_r;
  logic                           d_hit_r;
  seq_core_t                      d_core_r;
  seq_outcome_t                   d_outcome_r;

  // stage 4, skew sample and row assembly
  logic           [CHANNEL_W-1:0] s4_channel_r;
  event_kind_e                    s4_kind_r;
  line_e                          s4_pkt_line_r;
  logic                           s4_enable_r;
  seq_line_t                      s4_line_r;
  logic                           s4_match_t_r;
  logic                           s4_match_h1_r;
  logic                           s4_match_h2_r;
  logic           [    SEQ_W-1:0] s4_first_seq_r;
  logic                           s4_line_update_r;
  logic                           s4_status_r;
  logic                           s4_dec_valid_r;
  port_decision_t                 s4_dec_r;
  logic                           s4_dlv_valid_r;
  dlv_entry_t                     s4_dlv_r;
  logic                           s4_cnt_valid_r;
  cnt_event_t                     s4_cnt_r;
  logic                           s4_halt_r;
  seq_line_t                      s4_line;
  seq_line_t                      s4_line_nxt;
  seq_row_t                       s4_row;

  // rows on their way into the ram, newest first
  logic                           t_valid_r;
  logic           [CHANNEL_W-1:0] t_channel_r;
  seq_row_t                       t_row_r;
  logic                           h1_valid_r;
  logic           [CHANNEL_W-1:0] h1_channel_r;
  seq_row_t                       h1_row_r;
  seq_line_t                      h2_line_r;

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

  // the packet does not say how wide its sequence field was, so a zero high word is
  // taken as a 4-byte field, which agrees with an 8-byte one within 2^31 of the frontier
  // forwarding matches are found a stage early so that every row mux is driven from a flop
  always_ff @(posedge i_clk) begin
    s1_match_d_r  <= s3_valid_r && s3_pkt_r.hit && (s3_pkt_r.channel == i_pkt.channel);
    s1_match_t_r  <= d_valid_r && d_hit_r && (s4_channel_r == i_pkt.channel);
    s1_match_h1_r <= t_valid_r && (t_channel_r == i_pkt.channel);
    s1_same_r     <= s1_valid_r && s1_pkt_r.hit && (s1_pkt_r.channel == i_pkt.channel);
  end

  always_ff @(posedge i_clk) begin
    s1_pkt_r    <= i_pkt;
    s1_narrow_r <= !i_pkt.seq_64;
    s1_count_r  <= i_pkt.heartbeat ? '0 : i_pkt.count;
    s1_end_r    <= i_pkt.seq + (i_pkt.heartbeat ? SEQ_W'(0) : SEQ_W'(i_pkt.count));
  end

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
    s2_count_r  <= s1_count_r;
    s2_end_r    <= s1_end_r;
    s2_row_r    <= s1_row;
    s2_match_d_r <= s3_valid_r && s3_pkt_r.hit && (s3_pkt_r.channel == s1_pkt_r.channel);
    s2_same_r   <= s1_same_r;
  end

  // stage 2, every subtraction and wide compare of the decision
  always_comb begin
    s2_base = s2_row_r.core;
    if (s2_match_d_r) begin
      s2_base = d_core_r;
    end
  end

  always_comb begin
    cand_frontier[CAND_BASE]  = s2_base.frontier;
    cand_known[CAND_BASE]     = 1'b1;
    cand_frontier[CAND_END]   = s3_prep_r.end_seq;
    cand_known[CAND_END]      = !s3_prep_r.narrow;
    cand_frontier[CAND_FIRST] = SEQ_W'(s3_pkt_r.cfg.first_seq);
    cand_known[CAND_FIRST]    = 1'b1;
    cand_frontier[CAND_OWN]   = SEQ_W'(s2_pkt_r.cfg.first_seq);
    cand_known[CAND_OWN]      = 1'b1;
  end

  for (genvar cand = 0; cand < NUM_CANDS; cand++) begin : g_cand
    dfh_seq_compare u_compare (
        .i_narrow  (s2_narrow_r),
        .i_known   (cand_known[cand]),
        .i_first   (s2_pkt_r.seq),
        .i_end     (s2_end_r),
        .i_frontier(cand_frontier[cand]),
        .o_cmp     (s2_prep.cmp[cand])
    );
  end

  // a is fresh when b's time minus a's time is below the staleness, taken as one
  // three-input subtraction so that a's time may also lie after b's
  function automatic logic a_fresh(input logic [TIME_W-1:0] b_time, input logic [TIME_W-1:0] a_time,
                                   input logic [31:0] staleness);
    logic [STALE_W-1:0] margin;
    margin = STALE_W'(b_time) - STALE_W'(a_time) - STALE_W'(staleness);
    return margin[STALE_W-1];
  endfunction

  always_comb begin
    s2_prep.narrow = s2_narrow_r;
    s2_prep.end_seq = s2_end_r;
    s2_prep.end_wrap = (s2_end_r[HALF_W-1:0] < s2_pkt_r.seq[HALF_W-1:0]);
    s2_prep.count = s2_count_r;
    s2_prep.same_ahead = s2_same_r && s3_valid_r;
    s2_prep.id_current = (s2_pkt_r.session_id == s2_base.current_id);
    s2_prep.id_previous = (s2_pkt_r.session_id == s2_base.previous_id);
    s2_prep.id_ahead = (s2_pkt_r.session_id == s3_pkt_r.session_id);
    s2_prep.fresh_base = a_fresh(s2_pkt_r.timestamp, s2_base.last_a_ns, s2_pkt_r.cfg.staleness_ns);
    s2_prep.fresh_ahead =
        a_fresh(s2_pkt_r.timestamp, s3_pkt_r.timestamp, s2_pkt_r.cfg.staleness_ns);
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
  dfh_seq_decide u_decide (
      .i_valid        (s3_valid_r),
      .i_pkt          (s3_pkt_r),
      .i_prep         (s3_prep_r),
      .i_base         (s3_base_r),
      .i_ahead_core   (d_core_r),
      .i_ahead_outcome(d_outcome_r),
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
      .o_halt         (s3_halt)
  );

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
    end else begin
      d_valid_r        <= s3_valid_r;
      d_hit_r          <= s3_pkt_r.hit;
      s4_line_update_r <= s3_line_update;
      s4_status_r      <= s3_status;
      s4_dec_valid_r   <= s3_dec_valid;
      s4_dlv_valid_r   <= s3_dlv_valid;
      s4_cnt_valid_r   <= s3_cnt_valid;
      s4_halt_r        <= s3_halt;
    end
  end

  always_ff @(posedge i_clk) begin
    d_core_r       <= s3_core;
    d_outcome_r    <= s3_outcome;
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
    end else begin
      o_dec_valid    <= s4_dec_valid_r;
      o_dlv_valid    <= s4_dlv_valid_r;
      o_cnt_valid    <= s4_cnt_valid_r;
      o_status_valid <= s4_status_r;
      o_halt_valid   <= s4_halt_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec                  <= s4_dec_r;
    o_dlv                  <= s4_dlv_r;
    o_cnt                  <= s4_cnt_r;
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

  property p_no_gap_events;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_valid |-> (i_pkt.kind inside {EVENT_NONE, EVENT_STATUS_READ, EVENT_QUIESCE,
                                       EVENT_CHANNEL_RESET});
  endproperty
  a_no_gap_events :
  assert property (p_no_gap_events);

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

  property p_single_entry_kind;
    @(posedge i_clk) disable iff (!i_rst_n) o_dlv_valid |-> (o_dlv.kind != ITEM_RESERVED);
  endproperty
  a_single_entry_kind :
  assert property (p_single_entry_kind);
`endif

endmodule
