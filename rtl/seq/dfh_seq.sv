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

  // stage 1
  logic                           s1_valid;
  seq_pkt_t                       s1_pkt;
  logic                           s1_narrow;
  logic           [    SEQ_W-1:0] s1_end;
  logic           [   NEED_W-1:0] s1_need;
  seq_row_t                       s1_row;
  logic                           s1_same;
  logic           [    SEQ_W-1:0] s1_own_cover;

  // stage 2
  logic                           s2_valid;
  seq_pkt_t                       s2_pkt;
  seq_prep_t                      s2_prep;
  seq_core_t                      s2_base;
  seq_line_t                      s2_line;

  // stage 3, decision of the next row
  logic                           s3_valid_r;
  seq_pkt_t                       s3_pkt_r;
  seq_prep_t                      s3_prep_r;
  seq_line_t                      s3_line_r;
  seq_core_t                      s3_view_r;
  seq_outcome_t                   s3_outcome_r;
  logic                           s3_held_r;
  seq_prep_t                      s3_prep;
  seq_look_t                      s3_look;
  seq_core_t                      s3_core;
  seq_outcome_t                   s3_outcome;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                           cell_take;
  logic                           rec_take;
  logic                           ctrl_take;
  logic           [    SEQ_W-1:0] core_first_seq;
  logic                           core_line_update;
  logic                           core_status;
  logic                           core_dec_valid;
  port_decision_t                 core_dec;
  logic                           core_dlv_valid;
  dlv_entry_t                     core_dlv;
  logic                           core_cnt_valid;
  cnt_event_t                     core_cnt;
  logic                           core_halt;
  seq_gap_out_t                   core_gap;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_core_t                      next_view;
  seq_outcome_t                   next_outcome;

  // stage 3 again, for the offer takes and the outcome
  seq_pkt_t                       take_pkt_r;
  seq_prep_t                      take_prep_r;
  seq_core_t                      take_view_r;
  seq_outcome_t                   take_outcome_r;
  logic                           take_held_r;
  seq_prep_t                      take_prep;
  seq_look_t                      take_look;
  seq_outcome_t                   take_outcome;
  /* verilator lint_off UNUSEDSIGNAL */
  seq_core_t                      take_core;
  logic           [    SEQ_W-1:0] take_first_seq;
  logic                           take_line_update;
  logic                           take_status;
  logic                           take_dec_valid;
  port_decision_t                 take_dec;
  logic                           take_dlv_valid;
  dlv_entry_t                     take_dlv;
  logic                           take_cnt_valid;
  cnt_event_t                     take_cnt;
  logic                           take_halt;
  seq_gap_out_t                   take_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  // stage 3 a third time, for the outputs
  seq_pkt_t                       out_pkt_r;
  seq_prep_t                      out_prep_r;
  seq_outcome_t                   out_outcome_r;
  logic                           out_held_r;
  seq_prep_t                      out_prep;
  seq_look_t                      out_look;

  // stage 4, the output copy of the decision from its own start state
  logic                           late_valid_r;
  seq_pkt_t                       late_pkt_r;
  seq_prep_t                      late_prep_r;
  seq_look_t                      late_look_r;
  logic                           late_cell_valid_r;
  logic           [   CELL_W-1:0] late_cell_r;
  logic                           late_rec_valid_r;
  logic           [GAP_REC_W-1:0] late_rec_r;
  logic           [    TAG_W-1:0] late_rec_tag_r;
  logic                           late_ctrl_valid_r;
  logic           [   CTRL_W-1:0] late_ctrl_r;
  logic                           late_status;
  logic                           late_dec_valid;
  port_decision_t                 late_dec;
  logic                           late_dlv_valid;
  dlv_entry_t                     late_dlv;
  logic                           late_cnt_valid;
  cnt_event_t                     late_cnt;
  logic                           late_halt;
  seq_gap_out_t                   late_gap;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [    SEQ_W-1:0] late_first_seq;
  logic                           late_line_update;
  logic                           out_cell_take;
  logic                           out_rec_take;
  logic                           out_ctrl_take;
  seq_core_t                      out_core;
  seq_outcome_t                   out_outcome;
  /* verilator lint_on UNUSEDSIGNAL */

  // decision results, which are also the forwarding source for the next stages
  logic                           d_valid_r;
  logic                           d_hit_r;
  logic           [CHANNEL_W-1:0] d_channel_r;
  seq_core_t                      d_core_r;

  // rows on their way into the ram, newest first
  logic                           t_valid;
  logic           [CHANNEL_W-1:0] t_channel;
  seq_row_t                       t_row;
  seq_row_t                       h1_row;

  // stages 0 and 1, state read and forwarding
  dfh_seq_read u_read (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_init_done      (o_init_done),
      .i_pkt_valid      (i_pkt_valid),
      .i_pkt            (i_pkt),
      .i_decide_valid   (s3_valid_r && s3_pkt_r.hit),
      .i_decide_channel (s3_pkt_r.channel),
      .i_decided_valid  (d_valid_r && d_hit_r),
      .i_decided_channel(d_channel_r),
      .i_decided_core   (d_core_r),
      .i_write_valid    (t_valid),
      .i_write_channel  (t_channel),
      .i_write_row      (t_row),
      .i_written_row    (h1_row),
      .o_valid          (s1_valid),
      .o_pkt            (s1_pkt),
      .o_narrow         (s1_narrow),
      .o_end            (s1_end),
      .o_need           (s1_need),
      .o_row            (s1_row),
      .o_same           (s1_same),
      .o_own_cover      (s1_own_cover)
  );

  // pop and freed counts of the packet's channel
  assign o_gap_rd_valid   = i_pkt_valid;
  assign o_gap_rd_channel = i_pkt.channel;

  // stage 2, compares
  dfh_seq_prep u_prep (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_valid            (s1_valid),
      .i_pkt              (s1_pkt),
      .i_narrow           (s1_narrow),
      .i_end              (s1_end),
      .i_need             (s1_need),
      .i_row              (s1_row),
      .i_same             (s1_same),
      .i_own_cover        (s1_own_cover),
      .i_pop_count        (i_pop_count),
      .i_freed_cells      (i_freed_cells),
      .i_freed_total      (i_freed_total),
      .i_pop_valid        (i_pop_valid),
      .i_pop_channel      (i_pop_channel),
      .i_watermark        (i_watermark),
      .i_ahead_valid      (s3_valid_r),
      .i_ahead_pkt        (s3_pkt_r),
      .i_ahead_prep       (s3_prep_r),
      .i_ahead_frontier_hi(s3_view_r.frontier[SEQ_W-1:HALF_W]),
      .i_decided_core     (d_core_r),
      .i_cell_take        (o_cell_take),
      .o_valid            (s2_valid),
      .o_pkt              (s2_pkt),
      .o_prep             (s2_prep),
      .o_base             (s2_base),
      .o_line             (s2_line)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s3_valid_r <= 1'b0;
    end else begin
      s3_valid_r <= s2_valid;
    end
  end

  // The row and outcome that a decision reads are selected here, as the decision ahead
  // ends, so that the decision does not start behind a select of several thousand loads.
  always_comb begin
    next_view    = s2_prep.same_ahead ? s3_core : s2_base;
    next_outcome = s2_prep.same_ahead ? take_outcome : plain_outcome();
  end

  always_ff @(posedge i_clk) begin
    s3_pkt_r     <= s2_pkt;
    s3_prep_r    <= s2_prep;
    s3_line_r    <= s2_line;
    s3_view_r    <= next_view;
    s3_outcome_r <= next_outcome;
    s3_held_r    <= take_outcome.held;
  end

  // stage 3, the decision selects among compare results
  dfh_seq_view u_view (
      .i_channel     (s3_pkt_r.channel),
      .i_prep        (s3_prep_r),
      .i_view        (s3_view_r),
      .i_view_outcome(s3_outcome_r),
      .i_ahead_held  (s3_held_r),
      .i_pop_valid   (i_pop_valid),
      .i_pop_channel (i_pop_channel),
      .o_prep        (s3_prep),
      .o_look        (s3_look)
  );

  dfh_seq_decide u_decide (
      .i_valid      (s3_valid_r),
      .i_pkt        (s3_pkt_r),
      .i_prep       (s3_prep),
      .i_look       (s3_look),
      .i_cell_valid (i_cell_valid),
      .i_cell       (i_cell),
      .i_rec_valid  (i_rec_valid),
      .i_rec        (i_rec),
      .i_rec_tag    (i_rec_tag),
      .i_ctrl_valid (i_ctrl_valid),
      .i_ctrl       (i_ctrl),
      .o_cell_take  (cell_take),
      .o_rec_take   (rec_take),
      .o_ctrl_take  (ctrl_take),
      .o_core       (s3_core),
      .o_outcome    (s3_outcome),
      .o_first_seq  (core_first_seq),
      .o_line_update(core_line_update),
      .o_status     (core_status),
      .o_dec_valid  (core_dec_valid),
      .o_dec        (core_dec),
      .o_dlv_valid  (core_dlv_valid),
      .o_dlv        (core_dlv),
      .o_cnt_valid  (core_cnt_valid),
      .o_cnt        (core_cnt),
      .o_halt       (core_halt),
      .o_gap        (core_gap)
  );

  // The decision signals that select the next row and the outputs have thousands of loads
  // each. Three copies of the decision, each from its own copies of the stage-3 flops, share
  // them out: the first drives the row, the second the takes, which leave the unit in the
  // decision cycle, and the outcome, and the third the outputs. The take copies are reset
  // to zeros and the output copies to ones, which keeps synthesis from merging the sets.
  // The output copy reads the row from the first copy's flops, because every bit of the new
  // row already loads the select that ends the decision loop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_pkt_r     <= '0;
      take_prep_r    <= '0;
      take_view_r    <= '0;
      take_outcome_r <= '0;
      take_held_r    <= 1'b0;
    end else begin
      take_pkt_r     <= s2_pkt;
      take_prep_r    <= s2_prep;
      take_view_r    <= next_view;
      take_outcome_r <= next_outcome;
      take_held_r    <= take_outcome.held;
    end
  end

  dfh_seq_view u_view_take (
      .i_channel     (take_pkt_r.channel),
      .i_prep        (take_prep_r),
      .i_view        (take_view_r),
      .i_view_outcome(take_outcome_r),
      .i_ahead_held  (take_held_r),
      .i_pop_valid   (i_pop_valid),
      .i_pop_channel (i_pop_channel),
      .o_prep        (take_prep),
      .o_look        (take_look)
  );

  dfh_seq_decide u_decide_take (
      .i_valid      (s3_valid_r),
      .i_pkt        (take_pkt_r),
      .i_prep       (take_prep),
      .i_look       (take_look),
      .i_cell_valid (i_cell_valid),
      .i_cell       (i_cell),
      .i_rec_valid  (i_rec_valid),
      .i_rec        (i_rec),
      .i_rec_tag    (i_rec_tag),
      .i_ctrl_valid (i_ctrl_valid),
      .i_ctrl       (i_ctrl),
      .o_cell_take  (o_cell_take),
      .o_rec_take   (o_rec_take),
      .o_ctrl_take  (o_ctrl_take),
      .o_core       (take_core),
      .o_outcome    (take_outcome),
      .o_first_seq  (take_first_seq),
      .o_line_update(take_line_update),
      .o_status     (take_status),
      .o_dec_valid  (take_dec_valid),
      .o_dec        (take_dec),
      .o_dlv_valid  (take_dlv_valid),
      .o_dlv        (take_dlv),
      .o_cnt_valid  (take_cnt_valid),
      .o_cnt        (take_cnt),
      .o_halt       (take_halt),
      .o_gap        (take_gap)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pkt_r     <= '1;
      out_prep_r    <= '1;
      out_outcome_r <= '1;
      out_held_r    <= 1'b1;
    end else begin
      out_pkt_r     <= s2_pkt;
      out_prep_r    <= s2_prep;
      out_outcome_r <= next_outcome;
      out_held_r    <= take_outcome.held;
    end
  end

  dfh_seq_view u_view_out (
      .i_channel     (out_pkt_r.channel),
      .i_prep        (out_prep_r),
      .i_view        (s3_view_r),
      .i_view_outcome(out_outcome_r),
      .i_ahead_held  (out_held_r),
      .i_pop_valid   (i_pop_valid),
      .i_pop_channel (i_pop_channel),
      .o_prep        (out_prep),
      .o_look        (out_look)
  );

  // The outputs are not read by the next decision, so their copy of the decision runs a
  // stage later from the start state and offers sampled here. This keeps the list steps
  // and range ends off the stage-3 paths, at one more cycle of output latency.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_valid_r <= 1'b0;
    end else begin
      late_valid_r <= s3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    late_pkt_r        <= out_pkt_r;
    late_prep_r       <= out_prep;
    late_look_r       <= out_look;
    late_cell_valid_r <= i_cell_valid;
    late_cell_r       <= i_cell;
    late_rec_valid_r  <= i_rec_valid;
    late_rec_r        <= i_rec;
    late_rec_tag_r    <= i_rec_tag;
    late_ctrl_valid_r <= i_ctrl_valid;
    late_ctrl_r       <= i_ctrl;
  end

  dfh_seq_decide u_decide_out (
      .i_valid      (late_valid_r),
      .i_pkt        (late_pkt_r),
      .i_prep       (late_prep_r),
      .i_look       (late_look_r),
      .i_cell_valid (late_cell_valid_r),
      .i_cell       (late_cell_r),
      .i_rec_valid  (late_rec_valid_r),
      .i_rec        (late_rec_r),
      .i_rec_tag    (late_rec_tag_r),
      .i_ctrl_valid (late_ctrl_valid_r),
      .i_ctrl       (late_ctrl_r),
      .o_cell_take  (out_cell_take),
      .o_rec_take   (out_rec_take),
      .o_ctrl_take  (out_ctrl_take),
      .o_core       (out_core),
      .o_outcome    (out_outcome),
      .o_first_seq  (late_first_seq),
      .o_line_update(late_line_update),
      .o_status     (late_status),
      .o_dec_valid  (late_dec_valid),
      .o_dec        (late_dec),
      .o_dlv_valid  (late_dlv_valid),
      .o_dlv        (late_dlv),
      .o_cnt_valid  (late_cnt_valid),
      .o_cnt        (late_cnt),
      .o_halt       (late_halt),
      .o_gap        (late_gap)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r <= 1'b0;
      d_hit_r   <= 1'b0;
    end else begin
      d_valid_r <= s3_valid_r;
      d_hit_r   <= s3_pkt_r.hit;
    end
  end

  always_ff @(posedge i_clk) begin
    d_core_r    <= s3_core;
    d_channel_r <= s3_pkt_r.channel;
  end

  // stage 4 and the outputs
  dfh_seq_write u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_channel        (s3_pkt_r.channel),
      .i_kind           (s3_pkt_r.kind),
      .i_line           (s3_pkt_r.line),
      .i_row_line       (s3_line_r),
      .i_first_seq      (core_first_seq),
      .i_line_update    (core_line_update),
      .i_out_line       (late_pkt_r.line),
      .i_enable         (late_pkt_r.cfg.enable),
      .i_status         (late_status),
      .i_dec_valid      (late_dec_valid),
      .i_dec            (late_dec),
      .i_dlv_valid      (late_dlv_valid),
      .i_dlv            (late_dlv),
      .i_cnt_valid      (late_cnt_valid),
      .i_cnt            (late_cnt),
      .i_halt           (late_halt),
      .i_gap            (late_gap),
      .i_decided_valid  (d_valid_r),
      .i_decided_hit    (d_hit_r),
      .i_decided_channel(d_channel_r),
      .i_decided_core   (d_core_r),
      .o_write_valid    (t_valid),
      .o_write_channel  (t_channel),
      .o_write_row      (t_row),
      .o_written_row    (h1_row),
      .o_dec_valid      (o_dec_valid),
      .o_dec            (o_dec),
      .o_dlv_valid      (o_dlv_valid),
      .o_dlv            (o_dlv),
      .o_cnt_valid      (o_cnt_valid),
      .o_cnt            (o_cnt),
      .o_status_valid   (o_status_valid),
      .o_status         (o_status),
      .o_halt_valid     (o_halt_valid),
      .o_halt_channel   (o_halt_channel),
      .o_gap_cmd_valid  (o_gap_cmd_valid),
      .o_gap_cmd        (o_gap_cmd),
      .o_hold_valid     (o_hold_valid),
      .o_hold           (o_hold),
      .o_gap_upd_valid  (o_gap_upd_valid),
      .o_gap_upd        (o_gap_upd)
  );

`ifndef SYNTHESIS
  localparam int LATENCY = 6;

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
        (s3_core.frontier >= s3_view_r.frontier);
  endproperty
  a_frontier_monotonic :
  assert property (p_frontier_monotonic);

  property p_known_events;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_pkt_valid |-> !(i_pkt.kind inside {EVENT_RESERVED_6, EVENT_RESERVED_7});
  endproperty
  a_known_events :
  assert property (p_known_events);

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

  property p_output_copy;
    @(posedge i_clk) disable iff (!i_rst_n) late_valid_r |-> (out_core == $past(
        s3_core
    )) && (out_outcome == $past(
        s3_outcome
    )) && ({out_cell_take, out_rec_take, out_ctrl_take} == $past(
        {cell_take, rec_take, ctrl_take}
    )) && ({late_dec_valid, late_dlv_valid, late_cnt_valid} == $past(
        {core_dec_valid, core_dlv_valid, core_cnt_valid}
    )) && (late_gap == $past(
        core_gap
    )) && (late_dlv == $past(
        core_dlv
    ));
  endproperty
  a_output_copy :
  assert property (p_output_copy);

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
        ((s3_core.frontier == s3_view_r.frontier) && (s3_core.high_mark == s3_view_r.high_mark));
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
