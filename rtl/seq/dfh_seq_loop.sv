module dfh_seq_loop
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // stage 2
    input logic      i_valid,
    input seq_pkt_t  i_pkt,
    input seq_prep_t i_prep,
    input seq_core_t i_base,
    input seq_line_t i_line,

    // offers, taken in the decision cycle
    input  logic                 i_cell_valid,
    input  logic [   CELL_W-1:0] i_cell,
    input  logic                 i_rec_valid,
    input  logic [GAP_REC_W-1:0] i_rec,
    input  logic [    TAG_W-1:0] i_rec_tag,
    input  logic                 i_ctrl_valid,
    input  logic [   CTRL_W-1:0] i_ctrl,
    input  logic                 i_ctrl_second_valid,
    input  logic [   CTRL_W-1:0] i_ctrl_second,
    output logic                 o_cell_take,
    output logic                 o_rec_take,
    output logic                 o_ctrl_take,
    output logic                 o_ctrl_second_take,

    // pops reported in the decision cycle
    input logic                 i_pop_valid,
    input logic [CHANNEL_W-1:0] i_pop_channel,

    // stage 3
    output logic                  o_valid,
    output seq_pkt_t              o_pkt,
    output seq_prep_t             o_prep,
    output seq_line_t             o_line,
    output seq_core_t             o_view,
    output logic      [SEQ_W-1:0] o_first_seq,
    output logic                  o_line_update,

    // start of the output copy, registered beside the loop copies
    output seq_outcome_t o_next_outcome,
    output logic         o_next_held,

    // the decided row, stage 4
    output logic                      o_decided_valid,
    output logic                      o_decided_hit,
    output logic      [CHANNEL_W-1:0] o_decided_channel,
    output seq_core_t                 o_decided_core
);

  // row copy
  logic                       valid_r;
  seq_pkt_t                   pkt_r;
  seq_prep_t                  prep_r;
  seq_line_t                  line_r;
  seq_core_t                  view_r;
  seq_outcome_t               outcome_r;
  logic                       held_r;
  seq_prep_t                  prep;
  seq_look_t                  look;
  seq_core_t                  core;
  seq_outcome_t               outcome;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                       cell_take;
  logic                       rec_take;
  logic                       ctrl_take;
  logic                       ctrl_second_take;
  logic                       core_status;
  logic                       core_dec_valid;
  port_decision_t             core_dec;
  logic                       core_dlv_valid;
  dlv_entry_t                 core_dlv;
  logic                       core_cnt_valid;
  cnt_event_t                 core_cnt;
  logic                       core_halt;
  seq_gap_out_t               core_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  // take copy
  seq_pkt_t                   take_pkt_r;
  seq_prep_t                  take_prep_r;
  seq_core_t                  take_view_r;
  seq_outcome_t               take_outcome_r;
  logic                       take_held_r;
  seq_prep_t                  take_prep;
  seq_look_t                  take_look;
  seq_outcome_t               take_outcome;
  /* verilator lint_off UNUSEDSIGNAL */
  seq_core_t                  take_core;
  logic           [SEQ_W-1:0] take_first_seq;
  logic                       take_line_update;
  logic                       take_status;
  logic                       take_dec_valid;
  port_decision_t             take_dec;
  logic                       take_dlv_valid;
  dlv_entry_t                 take_dlv;
  logic                       take_cnt_valid;
  cnt_event_t                 take_cnt;
  logic                       take_halt;
  seq_gap_out_t               take_gap;
  /* verilator lint_on UNUSEDSIGNAL */

  // forwarding select
  seq_core_t                  next_view;
  seq_outcome_t               next_outcome;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= i_valid;
    end
  end

  // The row and outcome that a decision reads are selected here, as the decision ahead
  // ends, so that the decision does not start behind a select of several thousand loads.
  always_comb begin
    next_view    = i_prep.same_ahead ? core : i_base;
    next_outcome = i_prep.same_ahead ? take_outcome : plain_outcome();
  end

  always_ff @(posedge i_clk) begin
    pkt_r     <= i_pkt;
    prep_r    <= i_prep;
    line_r    <= i_line;
    view_r    <= next_view;
    outcome_r <= next_outcome;
    held_r    <= take_outcome.held;
  end

  // the row copy selects among compare results and decides the next row
  dfh_seq_view u_view (
      .i_channel     (pkt_r.channel),
      .i_prep        (prep_r),
      .i_view        (view_r),
      .i_view_outcome(outcome_r),
      .i_ahead_held  (held_r),
      .i_pop_valid   (i_pop_valid),
      .i_pop_channel (i_pop_channel),
      .o_prep        (prep),
      .o_look        (look)
  );

  dfh_seq_decide u_decide (
      .i_valid            (valid_r),
      .i_pkt              (pkt_r),
      .i_prep             (prep),
      .i_look             (look),
      .i_cell_valid       (i_cell_valid),
      .i_cell             (i_cell),
      .i_rec_valid        (i_rec_valid),
      .i_rec              (i_rec),
      .i_rec_tag          (i_rec_tag),
      .i_ctrl_valid       (i_ctrl_valid),
      .i_ctrl             (i_ctrl),
      .i_ctrl_second_valid(i_ctrl_second_valid),
      .i_ctrl_second      (i_ctrl_second),
      .o_cell_take        (cell_take),
      .o_rec_take         (rec_take),
      .o_ctrl_take        (ctrl_take),
      .o_ctrl_second_take (ctrl_second_take),
      .o_core             (core),
      .o_outcome          (outcome),
      .o_first_seq        (o_first_seq),
      .o_line_update      (o_line_update),
      .o_status           (core_status),
      .o_dec_valid        (core_dec_valid),
      .o_dec              (core_dec),
      .o_dlv_valid        (core_dlv_valid),
      .o_dlv              (core_dlv),
      .o_cnt_valid        (core_cnt_valid),
      .o_cnt              (core_cnt),
      .o_halt             (core_halt),
      .o_gap              (core_gap)
  );

  // The decision signals that select the next row have thousands of loads each. The take
  // copy of the decision, from its own copies of the stage-3 flops, drives the takes, which
  // leave the unit in the decision cycle, and the outcome. Its flops are reset to zeros,
  // which keeps synthesis from merging them with the row copy.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      take_pkt_r     <= '0;
      take_prep_r    <= '0;
      take_view_r    <= '0;
      take_outcome_r <= '0;
      take_held_r    <= 1'b0;
    end else begin
      take_pkt_r     <= i_pkt;
      take_prep_r    <= i_prep;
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
      .i_valid            (valid_r),
      .i_pkt              (take_pkt_r),
      .i_prep             (take_prep),
      .i_look             (take_look),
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
      .o_core             (take_core),
      .o_outcome          (take_outcome),
      .o_first_seq        (take_first_seq),
      .o_line_update      (take_line_update),
      .o_status           (take_status),
      .o_dec_valid        (take_dec_valid),
      .o_dec              (take_dec),
      .o_dlv_valid        (take_dlv_valid),
      .o_dlv              (take_dlv),
      .o_cnt_valid        (take_cnt_valid),
      .o_cnt              (take_cnt),
      .o_halt             (take_halt),
      .o_gap              (take_gap)
  );

  // the decided row
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_decided_valid <= 1'b0;
      o_decided_hit   <= 1'b0;
    end else begin
      o_decided_valid <= valid_r;
      o_decided_hit   <= pkt_r.hit;
    end
  end

  always_ff @(posedge i_clk) begin
    o_decided_core    <= core;
    o_decided_channel <= pkt_r.channel;
  end

  assign o_valid        = valid_r;
  assign o_pkt          = pkt_r;
  assign o_prep         = prep_r;
  assign o_line         = line_r;
  assign o_view         = view_r;
  assign o_next_outcome = next_outcome;
  assign o_next_held    = take_outcome.held;

`ifndef SYNTHESIS
  property p_frontier_monotonic;
    @(posedge i_clk) disable iff (!i_rst_n)
    (valid_r && pkt_r.hit && !core.halted && core.session_valid && !outcome.session_change &&
        (pkt_r.kind != EVENT_CHANNEL_RESET)) |-> (core.frontier >= view_r.frontier);
  endproperty
  a_frontier_monotonic :
  assert property (p_frontier_monotonic);

  // gaps lie in order between the frontier and the high mark, and only the bounds are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic gaps_in_order(input seq_core_t row);
    logic ordered;
    ordered = (row.open_gaps <= OPEN_GAPS_W'(GAPS_PER_CHANNEL));
    if (row.open_gaps == '0) begin
      ordered = ordered && (row.frontier == row.high_mark);
    end else begin
      ordered = ordered && (row.frontier == row.gaps[0].start);
    end
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (OPEN_GAPS_W'(gap) < row.open_gaps) begin
        ordered = ordered && (row.gaps[gap].start < row.gaps[gap].end_seq);
        if (OPEN_GAPS_W'(gap + 1) < row.open_gaps) begin
          ordered = ordered && (row.gaps[gap].end_seq <= row.gaps[gap+1].start);
        end else begin
          ordered = ordered && (row.gaps[gap].end_seq <= row.high_mark);
        end
      end
    end
    return ordered;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  property p_gaps_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r |-> gaps_in_order(
        core
    );
  endproperty
  a_gaps_in_order :
  assert property (p_gaps_in_order);

  property p_take_copy;
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_r |-> ({o_cell_take, o_rec_take, o_ctrl_take, o_ctrl_second_take} ==
                 {cell_take, rec_take, ctrl_take, ctrl_second_take}) &&
        (take_core == core) && (take_outcome == outcome);
  endproperty
  a_take_copy :
  assert property (p_take_copy);

  // snapshot packets move neither E nor H until the end flag
  property p_snapshot_keeps_bounds;
    @(posedge i_clk) disable iff (!i_rst_n)
    (valid_r && (pkt_r.kind == EVENT_NONE) && (pkt_r.line == LINE_SNAPSHOT) && !pkt_r.snap_end) |->
        ((core.frontier == view_r.frontier) && (core.high_mark == view_r.high_mark));
  endproperty
  a_snapshot_keeps_bounds :
  assert property (p_snapshot_keeps_bounds);
`endif

endmodule
