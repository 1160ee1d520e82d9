package m107_pkg;

  import dfh_pkg::*;
  import dfh_seq_pkg::*;

  // the two compare candidates built from the frontier's high word minus one
  localparam int FIRST_DEC = CAND_S_HI + int'(HI_DEC);
  localparam int END_DEC = CAND_END_HI + int'(HI_DEC);

  // everything a decision drives
  typedef struct packed {
    logic             cell_take;
    logic             rec_take;
    logic             ctrl_take;
    logic             ctrl_second_take;
    seq_core_t        core;
    seq_outcome_t     outcome;
    logic [SEQ_W-1:0] first_seq;
    logic             line_update;
    logic             status;
    logic             dec_valid;
    port_decision_t   dec;
    logic             dlv_valid;
    dlv_entry_t       dlv;
    logic             cnt_valid;
    cnt_event_t       cnt;
    logic             halt;
    seq_gap_out_t     gap;
  } decision_t;

  // everything a decision reads
  typedef struct packed {
    logic                 valid;
    seq_pkt_t             pkt;
    seq_prep_t            prep;
    seq_look_t            look;
    logic                 cell_valid;
    logic [CELL_W-1:0]    offered_cell;
    logic                 rec_valid;
    logic [GAP_REC_W-1:0] rec;
    logic [TAG_W-1:0]     rec_tag;
    logic                 ctrl_valid;
    logic [CTRL_W-1:0]    ctrl;
    logic                 ctrl_second_valid;
    logic [CTRL_W-1:0]    ctrl_second;
  } decision_in_t;

  // the compare results against those two candidates cleared, the only part of a prep
  // that the faulted copy changes
  function automatic seq_prep_t common(input seq_prep_t prep);
    prep.cmp[FIRST_DEC] = '0;
    prep.cmp[END_DEC] = '0;
    prep.cover_le[FIRST_DEC] = 1'b0;
    prep.cover_le[END_DEC] = 1'b0;
    prep.cover_lt[FIRST_DEC] = 1'b0;
    prep.cover_lt[END_DEC] = 1'b0;
    return prep;
  endfunction

  // an outcome ahead that makes dfh_seq_view select one of the two candidates for a bound
  function automatic logic reads_dec(input seq_outcome_t outcome);
    int   index;
    logic found;
    found = 1'b0;
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      index = int'(outcome.source[bound]);
      if (outcome.narrow && (index == CAND_S)) begin
        index = CAND_S_HI + int'(outcome.first_hi);
      end else if (outcome.narrow && (index == CAND_END)) begin
        index = CAND_END_HI + int'(outcome.end_hi);
      end
      if ((index == FIRST_DEC) || (index == END_DEC)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

endpackage
