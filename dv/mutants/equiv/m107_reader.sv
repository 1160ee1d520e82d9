module m107_reader
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
  import m107_pkg::*;
(
    input logic                         i_valid,
    input seq_pkt_t                     i_pkt,
    input seq_prep_t                    i_prep,
    input seq_core_t                    i_view,
    input seq_outcome_t                 i_view_outcome,
    input logic                         i_ahead_held,
    input logic                         i_pop_valid,
    input logic         [CHANNEL_W-1:0] i_pop_channel,
    input seq_prep_t                    i_other_prep,
    input logic                         i_cell_valid,
    input logic         [   CELL_W-1:0] i_cell,
    input logic                         i_rec_valid,
    input logic         [GAP_REC_W-1:0] i_rec,
    input logic         [    TAG_W-1:0] i_rec_tag,
    input logic                         i_ctrl_valid,
    input logic         [   CTRL_W-1:0] i_ctrl,
    input logic                         i_ctrl_second_valid,
    input logic         [   CTRL_W-1:0] i_ctrl_second
);

  seq_prep_t prep;
  seq_prep_t other_prep;
  seq_look_t look;
  decision_t read;
  decision_t other;

  dfh_seq_view u_view (
      .i_channel     (i_pkt.channel),
      .i_prep        (i_prep),
      .i_view        (i_view),
      .i_view_outcome(i_view_outcome),
      .i_ahead_held  (i_ahead_held),
      .i_pop_valid   (i_pop_valid),
      .i_pop_channel (i_pop_channel),
      .o_prep        (prep),
      .o_look        (look)
  );

  // the same prep with any other compare results against the two candidates
  always_comb begin
    other_prep = prep;
    other_prep.cmp[FIRST_DEC] = i_other_prep.cmp[FIRST_DEC];
    other_prep.cmp[END_DEC] = i_other_prep.cmp[END_DEC];
    other_prep.cover_le[FIRST_DEC] = i_other_prep.cover_le[FIRST_DEC];
    other_prep.cover_le[END_DEC] = i_other_prep.cover_le[END_DEC];
    other_prep.cover_lt[FIRST_DEC] = i_other_prep.cover_lt[FIRST_DEC];
    other_prep.cover_lt[END_DEC] = i_other_prep.cover_lt[END_DEC];
  end

  dfh_seq_decide u_read (
      .i_valid            (i_valid),
      .i_pkt              (i_pkt),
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
      .o_cell_take        (read.cell_take),
      .o_rec_take         (read.rec_take),
      .o_ctrl_take        (read.ctrl_take),
      .o_ctrl_second_take (read.ctrl_second_take),
      .o_core             (read.core),
      .o_outcome          (read.outcome),
      .o_first_seq        (read.first_seq),
      .o_line_update      (read.line_update),
      .o_status           (read.status),
      .o_dec_valid        (read.dec_valid),
      .o_dec              (read.dec),
      .o_dlv_valid        (read.dlv_valid),
      .o_dlv              (read.dlv),
      .o_cnt_valid        (read.cnt_valid),
      .o_cnt              (read.cnt),
      .o_halt             (read.halt),
      .o_gap              (read.gap)
  );

  dfh_seq_decide u_other (
      .i_valid            (i_valid),
      .i_pkt              (i_pkt),
      .i_prep             (other_prep),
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
      .o_cell_take        (other.cell_take),
      .o_rec_take         (other.rec_take),
      .o_ctrl_take        (other.ctrl_take),
      .o_ctrl_second_take (other.ctrl_second_take),
      .o_core             (other.core),
      .o_outcome          (other.outcome),
      .o_first_seq        (other.first_seq),
      .o_line_update      (other.line_update),
      .o_status           (other.status),
      .o_dec_valid        (other.dec_valid),
      .o_dec              (other.dec),
      .o_dlv_valid        (other.dlv_valid),
      .o_dlv              (other.dlv),
      .o_cnt_valid        (other.cnt_valid),
      .o_cnt              (other.cnt),
      .o_halt             (other.halt),
      .o_gap              (other.gap)
  );

  always_comb begin
    assert (read == other);
    assert (!reads_dec(read.outcome));
  end

endmodule
