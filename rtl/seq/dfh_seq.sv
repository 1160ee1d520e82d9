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
    input  logic                 i_ctrl_second_valid,
    input  logic [   CTRL_W-1:0] i_ctrl_second,
    output logic                 o_ctrl_second_take,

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

  // stage 3, the decision loop
  logic                           s3_valid;
  seq_pkt_t                       s3_pkt;
  seq_prep_t                      s3_prep;
  seq_line_t                      s3_line;
  seq_core_t                      s3_view;
  logic           [    SEQ_W-1:0] s3_first_seq;
  logic                           s3_line_update;
  seq_outcome_t                   s3_next_outcome;
  logic                           s3_next_held;

  // stage 4, the decided row and the output copy of the decision
  logic                           d_valid;
  logic                           d_hit;
  logic           [CHANNEL_W-1:0] d_channel;
  seq_core_t                      d_core;
  logic                           late_valid;
  line_e                          late_line;
  logic                           late_enable;
  logic                           late_status;
  logic                           late_dec_valid;
  port_decision_t                 late_dec;
  logic                           late_dlv_valid;
  dlv_entry_t                     late_dlv;
  logic                           late_cnt_valid;
  cnt_event_t                     late_cnt;
  logic                           late_halt;
  seq_gap_out_t                   late_gap;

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
      .i_decide_valid   (s3_valid && s3_pkt.hit),
      .i_decide_channel (s3_pkt.channel),
      .i_decided_valid  (d_valid && d_hit),
      .i_decided_channel(d_channel),
      .i_decided_core   (d_core),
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
      .i_ahead_valid      (s3_valid),
      .i_ahead_pkt        (s3_pkt),
      .i_ahead_prep       (s3_prep),
      .i_ahead_frontier_hi(s3_view.frontier[SEQ_W-1:HALF_W]),
      .i_decided_core     (d_core),
      .i_cell_take        (o_cell_take),
      .o_valid            (s2_valid),
      .o_pkt              (s2_pkt),
      .o_prep             (s2_prep),
      .o_base             (s2_base),
      .o_line             (s2_line)
  );

  // stage 3, the decision loop
  dfh_seq_loop u_loop (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_valid            (s2_valid),
      .i_pkt              (s2_pkt),
      .i_prep             (s2_prep),
      .i_base             (s2_base),
      .i_line             (s2_line),
      .i_cell_valid       (i_cell_valid),
      .i_cell             (i_cell),
      .i_rec_valid        (i_rec_valid),
      .i_rec              (i_rec),
      .i_rec_tag          (i_rec_tag),
      .i_ctrl_valid       (i_ctrl_valid),
      .i_ctrl             (i_ctrl),
      .i_ctrl_second_valid(i_ctrl_second_valid),
      .i_ctrl_second      (i_ctrl_second),
      .o_cell_take        (o_cell_take),
      .o_rec_take         (o_rec_take),
      .o_ctrl_take        (o_ctrl_take),
      .o_ctrl_second_take (o_ctrl_second_take),
      .i_pop_valid        (i_pop_valid),
      .i_pop_channel      (i_pop_channel),
      .o_valid            (s3_valid),
      .o_pkt              (s3_pkt),
      .o_prep             (s3_prep),
      .o_line             (s3_line),
      .o_view             (s3_view),
      .o_first_seq        (s3_first_seq),
      .o_line_update      (s3_line_update),
      .o_next_outcome     (s3_next_outcome),
      .o_next_held        (s3_next_held),
      .o_decided_valid    (d_valid),
      .o_decided_hit      (d_hit),
      .o_decided_channel  (d_channel),
      .o_decided_core     (d_core)
  );

  // stages 3 and 4, the output copy of the decision
  dfh_seq_output u_output (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_pkt              (s2_pkt),
      .i_prep             (s2_prep),
      .i_outcome          (s3_next_outcome),
      .i_held             (s3_next_held),
      .i_valid            (s3_valid),
      .i_view             (s3_view),
      .i_cell_valid       (i_cell_valid),
      .i_cell             (i_cell),
      .i_rec_valid        (i_rec_valid),
      .i_rec              (i_rec),
      .i_rec_tag          (i_rec_tag),
      .i_ctrl_valid       (i_ctrl_valid),
      .i_ctrl             (i_ctrl),
      .i_ctrl_second_valid(i_ctrl_second_valid),
      .i_ctrl_second      (i_ctrl_second),
      .i_pop_valid        (i_pop_valid),
      .i_pop_channel      (i_pop_channel),
      .o_valid            (late_valid),
      .o_line             (late_line),
      .o_enable           (late_enable),
      .o_status           (late_status),
      .o_dec_valid        (late_dec_valid),
      .o_dec              (late_dec),
      .o_dlv_valid        (late_dlv_valid),
      .o_dlv              (late_dlv),
      .o_cnt_valid        (late_cnt_valid),
      .o_cnt              (late_cnt),
      .o_halt             (late_halt),
      .o_gap              (late_gap)
  );

  // stage 4 and the outputs
  dfh_seq_write u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_channel        (s3_pkt.channel),
      .i_kind           (s3_pkt.kind),
      .i_line           (s3_pkt.line),
      .i_row_line       (s3_line),
      .i_first_seq      (s3_first_seq),
      .i_line_update    (s3_line_update),
      .i_out_line       (late_line),
      .i_enable         (late_enable),
      .i_status         (late_status),
      .i_dec_valid      (late_dec_valid),
      .i_dec            (late_dec),
      .i_dlv_valid      (late_dlv_valid),
      .i_dlv            (late_dlv),
      .i_cnt_valid      (late_cnt_valid),
      .i_cnt            (late_cnt),
      .i_halt           (late_halt),
      .i_gap            (late_gap),
      .i_decided_valid  (d_valid),
      .i_decided_hit    (d_hit),
      .i_decided_channel(d_channel),
      .i_decided_core   (d_core),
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

  // The output copy decides a stage after the row copy and must reach the same result.
  property p_output_copy;
    @(posedge i_clk) disable iff (!i_rst_n) late_valid |-> (u_output.late_core == $past(
        u_loop.core
    )) && (u_output.late_outcome == $past(
        u_loop.outcome
    )) && ({u_output.late_cell_take, u_output.late_rec_take, u_output.late_ctrl_take,
            u_output.late_ctrl_second_take} == $past(
        {u_loop.cell_take, u_loop.rec_take, u_loop.ctrl_take, u_loop.ctrl_second_take}
    )) && ({late_dec_valid, late_dlv_valid, late_cnt_valid} == $past(
        {u_loop.core_dec_valid, u_loop.core_dlv_valid, u_loop.core_cnt_valid}
    )) && (late_gap == $past(
        u_loop.core_gap
    )) && (late_dlv == $past(
        u_loop.core_dlv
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

  // the second element is only ever taken with the first
  property p_second_control_offer;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_ctrl_second_take |-> i_ctrl_second_valid && o_ctrl_take;
  endproperty
  a_second_control_offer :
  assert property (p_second_control_offer);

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
    @(posedge i_clk) disable iff (!i_rst_n) o_gap_cmd_valid |-> (o_gap_cmd.uop_count != '0);
  endproperty
  a_step_count :
  assert property (p_step_count);

  // a count that can exceed the steps of a command is checked against them
  if ((1 << GAP_UOP_COUNT_W) - 1 > GAP_CMD_UOPS) begin : g_step_limit
    property p_step_limit;
      @(posedge i_clk) disable iff (!i_rst_n)
      o_gap_cmd_valid |-> (o_gap_cmd.uop_count <= GAP_UOP_COUNT_W'(GAP_CMD_UOPS));
    endproperty
    a_step_limit :
    assert property (p_step_limit);
  end

  property p_updates_packed;
    @(posedge i_clk) disable iff (!i_rst_n) (o_gap_upd_valid & (o_gap_upd_valid + 1'b1)) == '0;
  endproperty
  a_updates_packed :
  assert property (p_updates_packed);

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
