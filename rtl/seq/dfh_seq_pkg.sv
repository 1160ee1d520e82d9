package dfh_seq_pkg;

  import dfh_pkg::*;

  localparam int SKEW_W = 32;
  localparam int HALF_W = SEQ_W / 2;
  localparam int OPEN_GAPS_W = 3;
  localparam int HELD_CELLS_W = CELL_W + 1;

  // one open gap, bounds relative to the frontier
  typedef struct packed {
    logic [GAP_REC_W-1:0] record;
    logic [31:0]          start_offset;
    logic [31:0]          length;
  } seq_gap_t;

  // fields that are final when the decision stage ends
  typedef struct packed {
    logic                            session_valid;
    logic                            previous_valid;
    logic                            halted;
    logic [SESSION_ID_W-1:0]         current_id;
    logic [SESSION_ID_W-1:0]         previous_id;
    logic [SEQ_W-1:0]                frontier;
    logic [SEQ_W-1:0]                high_mark;
    logic [OPEN_GAPS_W-1:0]          open_gaps;
    seq_gap_t [GAPS_PER_CHANNEL-1:0] gaps;
    logic [HELD_CELLS_W-1:0]         held_cells;
    logic                            a_seen;
    logic                            b_seen;
    logic                            a_stale;
    logic [TIME_W-1:0]               last_a_ns;
    logic [TIME_W-1:0]               last_b_ns;
  } seq_core_t;

  // fields that are final one stage later, after the skew sample
  typedef struct packed {
    logic [SEQ_W-1:0]  last_a_seq;
    logic [SEQ_W-1:0]  last_b_seq;
    logic [SKEW_W-1:0] skew_ns;
  } seq_line_t;

  // channel state row
  typedef struct packed {
    seq_line_t line;
    seq_core_t core;
  } seq_row_t;
  localparam int ROW_STATE_W = $bits(seq_row_t);

  // candidate frontiers that a packet is compared against
  typedef enum logic [1:0] {
    CAND_BASE  = 2'd0,
    CAND_END   = 2'd1,
    CAND_FIRST = 2'd2,
    CAND_OWN   = 2'd3
  } seq_cand_e;
  localparam int NUM_CANDS = 4;

  // how a decision moved the frontier
  typedef enum logic [1:0] {
    MOVE_NONE  = 2'd0,
    MOVE_END   = 2'd1,
    MOVE_FIRST = 2'd2,
    MOVE_RESET = 2'd3
  } seq_move_e;

  // compare results against one candidate frontier
  typedef struct packed {
    logic               forward;
    logic               clamp;
    logic               duplicate;
    logic               wrap_up;
    logic               wrap_down;
    logic [SEQ_W-1:0]   lost;
    logic [COUNT_W-1:0] head_skip;
    logic [COUNT_W-1:0] tail_count;
  } seq_cmp_t;

  // what the packet one stage ahead did to the state, seen by the next decision
  typedef struct packed {
    seq_move_e move;
    logic      session_change;
    logic      restart;
    logic      line_a_update;
  } seq_outcome_t;

  // arithmetic done ahead of the decision
  typedef struct packed {
    logic                     narrow;
    logic [SEQ_W-1:0]         end_seq;
    logic                     end_wrap;
    logic [COUNT_W-1:0]       count;
    seq_cmp_t [NUM_CANDS-1:0] cmp;
    logic                     same_ahead;
    logic                     id_current;
    logic                     id_previous;
    logic                     id_ahead;
    logic                     fresh_base;
    logic                     fresh_ahead;
  } seq_prep_t;

endpackage
