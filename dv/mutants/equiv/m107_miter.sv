module m107_miter
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
  import m107_pkg::*;
(
    input logic                        i_clk,
    input logic                        i_rst_n,
    input logic                        i_pkt_valid,
    input seq_pkt_t                    i_pkt,
    input logic     [            13:0] i_watermark,
    input logic                        i_cell_valid,
    input logic     [      CELL_W-1:0] i_cell,
    input logic                        i_rec_valid,
    input logic     [   GAP_REC_W-1:0] i_rec,
    input logic     [       TAG_W-1:0] i_rec_tag,
    input logic                        i_ctrl_valid,
    input logic     [      CTRL_W-1:0] i_ctrl,
    input logic                        i_ctrl_second_valid,
    input logic     [      CTRL_W-1:0] i_ctrl_second,
    input logic     [    APPEND_W-1:0] i_pop_count,
    input logic     [CELL_COUNT_W-1:0] i_freed_cells,
    input logic     [CELL_COUNT_W-1:0] i_freed_total,
    input logic                        i_pop_valid,
    input logic     [   CHANNEL_W-1:0] i_pop_channel,

    // the ram read data, and the decisions of the two copies
    input seq_row_t  i_ram_data,
    input decision_t i_gold_decide,
    input decision_t i_gold_take,
    input decision_t i_gold_out,
    input decision_t i_gate_decide,
    input decision_t i_gate_take,
    input decision_t i_gate_out
);

  typedef struct packed {
    logic                          init_done;
    logic                          dec_valid;
    port_decision_t                dec;
    logic                          dlv_valid;
    dlv_entry_t                    dlv;
    logic                          cnt_valid;
    cnt_event_t                    cnt;
    logic                          status_valid;
    chan_status_t                  status;
    logic                          halt_valid;
    logic [CHANNEL_W-1:0]          halt_channel;
    logic                          cell_take;
    logic                          rec_take;
    logic                          ctrl_take;
    logic                          ctrl_second_take;
    logic                          gap_rd_valid;
    logic [CHANNEL_W-1:0]          gap_rd_channel;
    logic                          gap_cmd_valid;
    gap_cmd_t                      gap_cmd;
    logic                          hold_valid;
    hold_entry_t                   hold;
    logic [GAP_UPDATES-1:0]        gap_upd_valid;
    gap_update_t [GAP_UPDATES-1:0] gap_upd;
  } ports_t;

  ports_t gold;
  ports_t gate;

  dfh_seq u_gold (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (gold.init_done),
      .i_pkt_valid        (i_pkt_valid),
      .i_pkt              (i_pkt),
      .o_dec_valid        (gold.dec_valid),
      .o_dec              (gold.dec),
      .o_dlv_valid        (gold.dlv_valid),
      .o_dlv              (gold.dlv),
      .o_cnt_valid        (gold.cnt_valid),
      .o_cnt              (gold.cnt),
      .o_status_valid     (gold.status_valid),
      .o_status           (gold.status),
      .o_halt_valid       (gold.halt_valid),
      .o_halt_channel     (gold.halt_channel),
      .i_watermark        (i_watermark),
      .i_cell_valid       (i_cell_valid),
      .i_cell             (i_cell),
      .o_cell_take        (gold.cell_take),
      .i_rec_valid        (i_rec_valid),
      .i_rec              (i_rec),
      .i_rec_tag          (i_rec_tag),
      .o_rec_take         (gold.rec_take),
      .i_ctrl_valid       (i_ctrl_valid),
      .i_ctrl             (i_ctrl),
      .o_ctrl_take        (gold.ctrl_take),
      .i_ctrl_second_valid(i_ctrl_second_valid),
      .i_ctrl_second      (i_ctrl_second),
      .o_ctrl_second_take (gold.ctrl_second_take),
      .o_gap_rd_valid     (gold.gap_rd_valid),
      .o_gap_rd_channel   (gold.gap_rd_channel),
      .i_pop_count        (i_pop_count),
      .i_freed_cells      (i_freed_cells),
      .i_freed_total      (i_freed_total),
      .i_pop_valid        (i_pop_valid),
      .i_pop_channel      (i_pop_channel),
      .o_gap_cmd_valid    (gold.gap_cmd_valid),
      .o_gap_cmd          (gold.gap_cmd),
      .o_hold_valid       (gold.hold_valid),
      .o_hold             (gold.hold),
      .o_gap_upd_valid    (gold.gap_upd_valid),
      .o_gap_upd          (gold.gap_upd)
  );

  dfh_seq_gate u_gate (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (gate.init_done),
      .i_pkt_valid        (i_pkt_valid),
      .i_pkt              (i_pkt),
      .o_dec_valid        (gate.dec_valid),
      .o_dec              (gate.dec),
      .o_dlv_valid        (gate.dlv_valid),
      .o_dlv              (gate.dlv),
      .o_cnt_valid        (gate.cnt_valid),
      .o_cnt              (gate.cnt),
      .o_status_valid     (gate.status_valid),
      .o_status           (gate.status),
      .o_halt_valid       (gate.halt_valid),
      .o_halt_channel     (gate.halt_channel),
      .i_watermark        (i_watermark),
      .i_cell_valid       (i_cell_valid),
      .i_cell             (i_cell),
      .o_cell_take        (gate.cell_take),
      .i_rec_valid        (i_rec_valid),
      .i_rec              (i_rec),
      .i_rec_tag          (i_rec_tag),
      .o_rec_take         (gate.rec_take),
      .i_ctrl_valid       (i_ctrl_valid),
      .i_ctrl             (i_ctrl),
      .o_ctrl_take        (gate.ctrl_take),
      .i_ctrl_second_valid(i_ctrl_second_valid),
      .i_ctrl_second      (i_ctrl_second),
      .o_ctrl_second_take (gate.ctrl_second_take),
      .o_gap_rd_valid     (gate.gap_rd_valid),
      .o_gap_rd_channel   (gate.gap_rd_channel),
      .i_pop_count        (i_pop_count),
      .i_freed_cells      (i_freed_cells),
      .i_freed_total      (i_freed_total),
      .i_pop_valid        (i_pop_valid),
      .i_pop_channel      (i_pop_channel),
      .o_gap_cmd_valid    (gate.gap_cmd_valid),
      .o_gap_cmd          (gate.gap_cmd),
      .o_hold_valid       (gate.hold_valid),
      .o_hold             (gate.hold),
      .o_gap_upd_valid    (gate.gap_upd_valid),
      .o_gap_upd          (gate.gap_upd)
  );

  // registers of the two copies, equal but for the compare results against the two candidates
  logic read_related;
  logic prep_related;
  logic copies_related;
  logic decide_related;
  logic output_related;
  logic write_related;
  logic ports_related;
  logic outcome_clear;
  logic related;

  // state read
  assign read_related =
      (u_gold.u_read.init_active_r == u_gate.u_read.init_active_r) &&
      (u_gold.u_read.init_addr_r == u_gate.u_read.init_addr_r) &&
      (u_gold.u_read.last_carry_r == u_gate.u_read.last_carry_r) &&
      (u_gold.u_read.last_plus_r == u_gate.u_read.last_plus_r) &&
      (u_gold.u_read.match_d_r == u_gate.u_read.match_d_r) &&
      (u_gold.u_read.match_h1_r == u_gate.u_read.match_h1_r) &&
      (u_gold.u_read.match_t_r == u_gate.u_read.match_t_r) &&
      (u_gold.u_read.o_end == u_gate.u_read.o_end) &&
      (u_gold.u_read.o_narrow == u_gate.u_read.o_narrow) &&
      (u_gold.u_read.o_need == u_gate.u_read.o_need) &&
      (u_gold.u_read.o_pkt == u_gate.u_read.o_pkt) &&
      (u_gold.u_read.o_same == u_gate.u_read.o_same) &&
      (u_gold.u_read.o_valid == u_gate.u_read.o_valid);

  // compare stage
  assign prep_related =
      (u_gold.u_prep.end_r == u_gate.u_prep.end_r) &&
      (u_gold.u_prep.freed_r == u_gate.u_prep.freed_r) &&
      (u_gold.u_prep.freed_total_r == u_gate.u_prep.freed_total_r) &&
      (u_gold.u_prep.match_d_r == u_gate.u_prep.match_d_r) &&
      (u_gold.u_prep.narrow_r == u_gate.u_prep.narrow_r) &&
      (u_gold.u_prep.need_r == u_gate.u_prep.need_r) &&
      (u_gold.u_prep.o_pkt == u_gate.u_prep.o_pkt) &&
      (u_gold.u_prep.o_valid == u_gate.u_prep.o_valid) &&
      (u_gold.u_prep.own_cover_r == u_gate.u_prep.own_cover_r) &&
      (u_gold.u_prep.pop_r == u_gate.u_prep.pop_r) &&
      (u_gold.u_prep.reserved_total_r == u_gate.u_prep.reserved_total_r) &&
      (u_gold.u_prep.row_r == u_gate.u_prep.row_r) &&
      (u_gold.u_prep.same_r == u_gate.u_prep.same_r) &&
      (u_gold.u_prep.watermark_r == u_gate.u_prep.watermark_r);

  // prep copies, outside the two candidates
  assign copies_related = (common(
      u_gold.u_loop.prep_r
  ) == common(
      u_gate.u_loop.prep_r
  )) && (common(
      u_gold.u_loop.take_prep_r
  ) == common(
      u_gate.u_loop.take_prep_r
  )) && (common(
      u_gold.u_output.out_prep_r
  ) == common(
      u_gate.u_output.out_prep_r
  )) && (common(
      u_gold.u_output.late_prep_r
  ) == common(
      u_gate.u_output.late_prep_r
  ));

  // decision stage
  assign decide_related =
      (u_gold.u_loop.valid_r == u_gate.u_loop.valid_r) &&
      (u_gold.u_loop.pkt_r == u_gate.u_loop.pkt_r) &&
      (u_gold.u_loop.line_r == u_gate.u_loop.line_r) &&
      (u_gold.u_loop.view_r == u_gate.u_loop.view_r) &&
      (u_gold.u_loop.outcome_r == u_gate.u_loop.outcome_r) &&
      (u_gold.u_loop.held_r == u_gate.u_loop.held_r) &&
      (u_gold.u_loop.take_pkt_r == u_gate.u_loop.take_pkt_r) &&
      (u_gold.u_loop.take_view_r == u_gate.u_loop.take_view_r) &&
      (u_gold.u_loop.take_outcome_r == u_gate.u_loop.take_outcome_r) &&
      (u_gold.u_loop.take_held_r == u_gate.u_loop.take_held_r);

  // output stage
  assign output_related =
      (u_gold.u_output.out_pkt_r == u_gate.u_output.out_pkt_r) &&
      (u_gold.u_output.out_outcome_r == u_gate.u_output.out_outcome_r) &&
      (u_gold.u_output.out_held_r == u_gate.u_output.out_held_r) &&
      (u_gold.u_output.late_valid_r == u_gate.u_output.late_valid_r) &&
      (u_gold.u_output.late_pkt_r == u_gate.u_output.late_pkt_r) &&
      (u_gold.u_output.late_look_r == u_gate.u_output.late_look_r) &&
      (u_gold.u_output.late_cell_valid_r == u_gate.u_output.late_cell_valid_r) &&
      (u_gold.u_output.late_cell_r == u_gate.u_output.late_cell_r) &&
      (u_gold.u_output.late_rec_valid_r == u_gate.u_output.late_rec_valid_r) &&
      (u_gold.u_output.late_rec_r == u_gate.u_output.late_rec_r) &&
      (u_gold.u_output.late_rec_tag_r == u_gate.u_output.late_rec_tag_r) &&
      (u_gold.u_output.late_ctrl_valid_r == u_gate.u_output.late_ctrl_valid_r) &&
      (u_gold.u_output.late_ctrl_r == u_gate.u_output.late_ctrl_r) &&
      (u_gold.u_output.late_ctrl_second_valid_r == u_gate.u_output.late_ctrl_second_valid_r) &&
      (u_gold.u_output.late_ctrl_second_r == u_gate.u_output.late_ctrl_second_r) &&
      (u_gold.u_loop.o_decided_valid == u_gate.u_loop.o_decided_valid) &&
      (u_gold.u_loop.o_decided_hit == u_gate.u_loop.o_decided_hit) &&
      (u_gold.u_loop.o_decided_channel == u_gate.u_loop.o_decided_channel) &&
      (u_gold.u_loop.o_decided_core == u_gate.u_loop.o_decided_core);

  // row write
  assign write_related =
      (u_gold.u_write.cnt_r == u_gate.u_write.cnt_r) &&
      (u_gold.u_write.cnt_valid_r == u_gate.u_write.cnt_valid_r) &&
      (u_gold.u_write.dec_r == u_gate.u_write.dec_r) &&
      (u_gold.u_write.dec_valid_r == u_gate.u_write.dec_valid_r) &&
      (u_gold.u_write.dlv_r == u_gate.u_write.dlv_r) &&
      (u_gold.u_write.dlv_valid_r == u_gate.u_write.dlv_valid_r) &&
      (u_gold.u_write.first_seq_r == u_gate.u_write.first_seq_r) &&
      (u_gold.u_write.gap_r == u_gate.u_write.gap_r) &&
      (u_gold.u_write.h1_channel_r == u_gate.u_write.h1_channel_r) &&
      (u_gold.u_write.h1_valid_r == u_gate.u_write.h1_valid_r) &&
      (u_gold.u_write.h2_line_r == u_gate.u_write.h2_line_r) &&
      (u_gold.u_write.halt_channel_r == u_gate.u_write.halt_channel_r) &&
      (u_gold.u_write.halt_r == u_gate.u_write.halt_r) &&
      (u_gold.u_write.kind_r == u_gate.u_write.kind_r) &&
      (u_gold.u_write.line_r == u_gate.u_write.line_r) &&
      (u_gold.u_write.line_update_r == u_gate.u_write.line_update_r) &&
      (u_gold.u_write.lost_level_r == u_gate.u_write.lost_level_r) &&
      (u_gold.u_write.match_h1_r == u_gate.u_write.match_h1_r) &&
      (u_gold.u_write.match_h2_r == u_gate.u_write.match_h2_r) &&
      (u_gold.u_write.match_t_r == u_gate.u_write.match_t_r) &&
      (u_gold.u_write.out_line_r == u_gate.u_write.out_line_r) &&
      (u_gold.u_write.pkt_line_r == u_gate.u_write.pkt_line_r) &&
      (u_gold.u_write.status_r == u_gate.u_write.status_r) &&
      (u_gold.u_write.status_valid_r == u_gate.u_write.status_valid_r);

  // outputs
  assign ports_related =
      (u_gold.u_write.o_cnt == u_gate.u_write.o_cnt) &&
      (u_gold.u_write.o_cnt_valid == u_gate.u_write.o_cnt_valid) &&
      (u_gold.u_write.o_dec == u_gate.u_write.o_dec) &&
      (u_gold.u_write.o_dec_valid == u_gate.u_write.o_dec_valid) &&
      (u_gold.u_write.o_dlv == u_gate.u_write.o_dlv) &&
      (u_gold.u_write.o_dlv_valid == u_gate.u_write.o_dlv_valid) &&
      (u_gold.u_write.o_gap_cmd == u_gate.u_write.o_gap_cmd) &&
      (u_gold.u_write.o_gap_cmd_valid == u_gate.u_write.o_gap_cmd_valid) &&
      (u_gold.u_write.o_gap_upd == u_gate.u_write.o_gap_upd) &&
      (u_gold.u_write.o_gap_upd_valid == u_gate.u_write.o_gap_upd_valid) &&
      (u_gold.u_write.o_halt_channel == u_gate.u_write.o_halt_channel) &&
      (u_gold.u_write.o_halt_valid == u_gate.u_write.o_halt_valid) &&
      (u_gold.u_write.o_hold == u_gate.u_write.o_hold) &&
      (u_gold.u_write.o_hold_valid == u_gate.u_write.o_hold_valid) &&
      (u_gold.u_write.o_status == u_gate.u_write.o_status) &&
      (u_gold.u_write.o_status_valid == u_gate.u_write.o_status_valid) &&
      (u_gold.u_write.o_write_valid == u_gate.u_write.o_write_valid) &&
      (u_gold.u_write.o_write_channel == u_gate.u_write.o_write_channel) &&
      (u_gold.u_write.o_write_row == u_gate.u_write.o_write_row) &&
      (u_gold.u_write.o_written_row == u_gate.u_write.o_written_row);

  // no outcome flop selects either candidate
  assign outcome_clear = !reads_dec(
      u_gold.u_loop.outcome_r
  ) && !reads_dec(
      u_gold.u_loop.take_outcome_r
  ) && !reads_dec(
      u_gold.u_output.out_outcome_r
  );

  assign related = read_related && prep_related && copies_related && decide_related &&
      output_related && write_related && ports_related && outcome_clear;

  // both copies start related
  logic initial_step = 1'b1;
  always_ff @(posedge i_clk) begin
    initial_step <= 1'b0;
  end

  always_comb begin
    if (initial_step) begin
      assume (related);
    end
  end

  // both copies read the same row
  assign u_gold.u_read.u_state.free_data = i_ram_data;
  assign u_gate.u_read.u_state.free_data = i_ram_data;

  // Each decision is cut. Two copies of one decision that read the same inputs outside the
  // two candidates decide alike, and a decision behind a view leaves an outcome that reads
  // neither candidate. Both are proved on the real decision by m107_reader.
  assign u_gold.u_loop.u_decide.free = i_gold_decide;
  assign u_gold.u_loop.u_decide_take.free = i_gold_take;
  assign u_gold.u_output.u_decide_out.free = i_gold_out;
  assign u_gate.u_loop.u_decide.free = i_gate_decide;
  assign u_gate.u_loop.u_decide_take.free = i_gate_take;
  assign u_gate.u_output.u_decide_out.free = i_gate_out;

  always_comb begin
    assume ((u_gold.u_loop.u_decide.seen != u_gate.u_loop.u_decide.seen) || (i_gold_decide == i_gate_decide));
    assume ((u_gold.u_loop.u_decide_take.seen != u_gate.u_loop.u_decide_take.seen) || (i_gold_take == i_gate_take));
    assume ((u_gold.u_output.u_decide_out.seen != u_gate.u_output.u_decide_out.seen) || (i_gold_out == i_gate_out));
    assume (!reads_dec(i_gold_decide.outcome));
    assume (!reads_dec(i_gold_take.outcome));
    assume (!reads_dec(i_gate_decide.outcome));
    assume (!reads_dec(i_gate_take.outcome));
  end

  // every output and every ram input equal, and the copies stay related
  always_comb begin
    assert (gold == gate);
    assert (u_gold.u_read.ram_wr_en == u_gate.u_read.ram_wr_en);
    assert (u_gold.u_read.ram_wr_addr == u_gate.u_read.ram_wr_addr);
    assert (u_gold.u_read.ram_wr_data == u_gate.u_read.ram_wr_data);
    assert (related);
  end

endmodule
