module dfh_seq_decide
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
  import m107_pkg::*;
(
    input logic      i_valid,
    input seq_pkt_t  i_pkt,
    input seq_prep_t i_prep,
    input seq_look_t i_look,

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

    output seq_core_t                  o_core,
    output seq_outcome_t               o_outcome,
    output logic           [SEQ_W-1:0] o_first_seq,
    output logic                       o_line_update,
    output logic                       o_status,
    output logic                       o_dec_valid,
    output port_decision_t             o_dec,
    output logic                       o_dlv_valid,
    output dlv_entry_t                 o_dlv,
    output logic                       o_cnt_valid,
    output cnt_event_t                 o_cnt,
    output logic                       o_halt,
    output seq_gap_out_t               o_gap
);

  // The miter drives the decision, and ties the two copies' decisions together wherever
  // their inputs agree outside the two candidates.
  decision_in_t   seen;
  wire decision_t free;

  assign seen = '{
          valid: i_valid,
          pkt: i_pkt,
          prep: common(i_prep),
          look: i_look,
          cell_valid: i_cell_valid,
          offered_cell: i_cell,
          rec_valid: i_rec_valid,
          rec: i_rec,
          rec_tag: i_rec_tag,
          ctrl_valid: i_ctrl_valid,
          ctrl: i_ctrl,
          ctrl_second_valid: i_ctrl_second_valid,
          ctrl_second: i_ctrl_second
      };

  assign o_cell_take = free.cell_take;
  assign o_rec_take = free.rec_take;
  assign o_ctrl_take = free.ctrl_take;
  assign o_ctrl_second_take = free.ctrl_second_take;
  assign o_core = free.core;
  assign o_outcome = free.outcome;
  assign o_first_seq = free.first_seq;
  assign o_line_update = free.line_update;
  assign o_status = free.status;
  assign o_dec_valid = free.dec_valid;
  assign o_dec = free.dec;
  assign o_dlv_valid = free.dlv_valid;
  assign o_dlv = free.dlv;
  assign o_cnt_valid = free.cnt_valid;
  assign o_cnt = free.cnt;
  assign o_halt = free.halt;
  assign o_gap = free.gap;

endmodule
