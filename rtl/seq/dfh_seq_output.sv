module dfh_seq_output
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // stage 2, and the outcome that the loop selected for stage 3
    input seq_pkt_t     i_pkt,
    input seq_prep_t    i_prep,
    input seq_outcome_t i_outcome,
    input logic         i_held,

    // stage 3
    input logic      i_valid,
    input seq_core_t i_view,

    // offers and pops, sampled in the decision cycle
    input logic                 i_cell_valid,
    input logic [   CELL_W-1:0] i_cell,
    input logic                 i_rec_valid,
    input logic [GAP_REC_W-1:0] i_rec,
    input logic [    TAG_W-1:0] i_rec_tag,
    input logic                 i_ctrl_valid,
    input logic [   CTRL_W-1:0] i_ctrl,
    input logic                 i_ctrl_second_valid,
    input logic [   CTRL_W-1:0] i_ctrl_second,
    input logic                 i_pop_valid,
    input logic [CHANNEL_W-1:0] i_pop_channel,

    // stage 4
    output logic           o_valid,
    output line_e          o_line,
    output logic           o_enable,
    output logic           o_status,
    output logic           o_dec_valid,
    output port_decision_t o_dec,
    output logic           o_dlv_valid,
    output dlv_entry_t     o_dlv,
    output logic           o_cnt_valid,
    output cnt_event_t     o_cnt,
    output logic           o_halt,
    output seq_gap_out_t   o_gap
);

  // stage 3
  seq_pkt_t                     out_pkt_r;
  seq_prep_t                    out_prep_r;
  seq_outcome_t                 out_outcome_r;
  logic                         out_held_r;
  seq_prep_t                    out_prep;
  seq_look_t                    out_look;

  // stage 4
  logic                         late_valid_r;
  seq_pkt_t                     late_pkt_r;
  seq_prep_t                    late_prep_r;
  seq_look_t                    late_look_r;
  logic                         late_cell_valid_r;
  logic         [   CELL_W-1:0] late_cell_r;
  logic                         late_rec_valid_r;
  logic         [GAP_REC_W-1:0] late_rec_r;
  logic         [    TAG_W-1:0] late_rec_tag_r;
  logic                         late_ctrl_valid_r;
  logic         [   CTRL_W-1:0] late_ctrl_r;
  logic                         late_ctrl_second_valid_r;
  logic         [   CTRL_W-1:0] late_ctrl_second_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic         [    SEQ_W-1:0] late_first_seq;
  logic                         late_line_update;
  logic                         late_cell_take;
  logic                         late_rec_take;
  logic                         late_ctrl_take;
  logic                         late_ctrl_second_take;
  seq_core_t                    late_core;
  seq_outcome_t                 late_outcome;
  /* verilator lint_on UNUSEDSIGNAL */

  // The output copy has flops of its own, so that the loop copies keep their loads. Its
  // flops are reset to ones, which keeps synthesis from merging them with the take copy.
  // It reads the row from the loop's row flops, because every bit of the new row already
  // loads the select that ends the decision loop.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pkt_r     <= '1;
      out_prep_r    <= '1;
      out_outcome_r <= '1;
      out_held_r    <= 1'b1;
    end else begin
      out_pkt_r     <= i_pkt;
      out_prep_r    <= i_prep;
      out_outcome_r <= i_outcome;
      out_held_r    <= i_held;
    end
  end

  dfh_seq_view u_view_out (
      .i_channel     (out_pkt_r.channel),
      .i_prep        (out_prep_r),
      .i_view        (i_view),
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
      late_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    late_pkt_r               <= out_pkt_r;
    late_prep_r              <= out_prep;
    late_look_r              <= out_look;
    late_cell_valid_r        <= i_cell_valid;
    late_cell_r              <= i_cell;
    late_rec_valid_r         <= i_rec_valid;
    late_rec_r               <= i_rec;
    late_rec_tag_r           <= i_rec_tag;
    late_ctrl_valid_r        <= i_ctrl_valid;
    late_ctrl_r              <= i_ctrl;
    late_ctrl_second_valid_r <= i_ctrl_second_valid;
    late_ctrl_second_r       <= i_ctrl_second;
  end

  dfh_seq_decide u_decide_out (
      .i_valid            (late_valid_r),
      .i_pkt              (late_pkt_r),
      .i_prep             (late_prep_r),
      .i_look             (late_look_r),
      .i_cell_valid       (late_cell_valid_r),
      .i_cell             (late_cell_r),
      .i_rec_valid        (late_rec_valid_r),
      .i_rec              (late_rec_r),
      .i_rec_tag          (late_rec_tag_r),
      .i_ctrl_valid       (late_ctrl_valid_r),
      .i_ctrl             (late_ctrl_r),
      .i_ctrl_second_valid(late_ctrl_second_valid_r),
      .i_ctrl_second      (late_ctrl_second_r),
      .o_cell_take        (late_cell_take),
      .o_rec_take         (late_rec_take),
      .o_ctrl_take        (late_ctrl_take),
      .o_ctrl_second_take (late_ctrl_second_take),
      .o_core             (late_core),
      .o_outcome          (late_outcome),
      .o_first_seq        (late_first_seq),
      .o_line_update      (late_line_update),
      .o_status           (o_status),
      .o_dec_valid        (o_dec_valid),
      .o_dec              (o_dec),
      .o_dlv_valid        (o_dlv_valid),
      .o_dlv              (o_dlv),
      .o_cnt_valid        (o_cnt_valid),
      .o_cnt              (o_cnt),
      .o_halt             (o_halt),
      .o_gap              (o_gap)
  );

  assign o_valid  = late_valid_r;
  assign o_line   = late_pkt_r.line;
  assign o_enable = late_pkt_r.cfg.enable;

endmodule
