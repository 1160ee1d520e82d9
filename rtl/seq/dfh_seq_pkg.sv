package dfh_seq_pkg;

  import dfh_pkg::*;

  localparam int SKEW_W = 32;
  localparam int HALF_W = SEQ_W / 2;
  localparam int OPEN_GAPS_W = 3;
  localparam int NEED_W = PACKET_CELLS_W;

  // one open gap [start, end_seq) and the held segment behind it
  typedef struct packed {
    logic [GAP_REC_W-1:0] record;
    logic [TAG_W-1:0]     tag;
    logic [SEQ_W-1:0]     start;
    logic [SEQ_W-1:0]     end_seq;
    logic [APPEND_W-1:0]  segment;
    logic                 waiting;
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
    logic [CELL_COUNT_W-1:0]         reserved;
    logic [APPEND_W-1:0]             appends;
    logic                            a_seen;
    logic                            b_seen;
    logic                            a_stale;
    logic [TIME_W-1:0]               last_a_ns;
    logic [TIME_W-1:0]               last_b_ns;
    logic                            snap_active;
    logic [SEQ_W-1:0]                snap_cover;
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

  // bounds of the state row that a packet is compared against
  localparam int NUM_BOUNDS = 2 + 2 * GAPS_PER_CHANNEL;
  localparam int BOUND_E = 0;
  localparam int BOUND_H = 1;
  localparam int BOUND_START = 2;
  localparam int BOUND_END = 2 + GAPS_PER_CHANNEL;

  // compare candidates: the bounds as read, then the values that the packet one
  // stage ahead can write into a bound, the last one being its snapshot cover L + 1
  localparam int CAND_W = 5;
  localparam int CAND_S = NUM_BOUNDS;
  localparam int CAND_END = NUM_BOUNDS + 1;
  localparam int CAND_FIRST = NUM_BOUNDS + 2;
  localparam int CAND_OWN = NUM_BOUNDS + 3;
  localparam int CAND_S_HI = NUM_BOUNDS + 4;
  localparam int NUM_HI = 5;
  localparam int CAND_END_HI = CAND_S_HI + NUM_HI;
  localparam int CAND_COVER = CAND_END_HI + NUM_HI;
  localparam int NUM_CANDS = CAND_COVER + 1;

  // high word of a widened 4-byte sequence, relative to the frontier it was widened against
  typedef enum logic [2:0] {
    HI_DEC  = 3'd0,
    HI_SAME = 3'd1,
    HI_INC  = 3'd2,
    HI_ZERO = 3'd3,
    HI_ONE  = 3'd4
  } seq_hi_e;

  // compare results of a packet against one candidate bound
  typedef struct packed {
    logic bound_hi_zero;
    logic forward;
    logic clamp;
    logic at;
    logic duplicate;
    logic end_below;
    logic wide;
    logic wrap_up;
    logic wrap_down;
    logic end_lo_above;
    logic end_lo_below;
  } seq_cmp_t;

  // what the packet one stage ahead did to the state, seen by the next decision
  typedef struct packed {
    logic [NUM_BOUNDS-1:0][CAND_W-1:0] source;
    logic                              narrow;
    seq_hi_e                           first_hi;
    seq_hi_e                           end_hi;
    logic                              session_change;
    logic                              restart;
    logic                              line_a_update;
    logic                              appended;
    logic                              held;
    logic                              cover_set;
  } seq_outcome_t;

  // arithmetic done ahead of the decision
  typedef struct packed {
    logic                     narrow;
    logic [SEQ_W-1:0]         end_seq;
    logic                     end_wrap;
    logic [NEED_W-1:0]        need;
    seq_cmp_t [NUM_CANDS-1:0] cmp;
    logic                     same_ahead;
    logic                     id_current;
    logic                     id_previous;
    logic                     id_ahead;
    logic                     fresh_base;
    logic                     fresh_ahead;
    logic                     queue_empty;
    logic                     queue_one;
    logic                     quota_base;
    logic                     quota_ahead;
    logic                     room_base;
    logic                     room_ahead;
    logic [NUM_BOUNDS-1:0]    hi_same;
    logic [NUM_BOUNDS-1:0]    hi_next;
    logic [SEQ_W-1:0]         cover_seq;
    logic                     cover_ahead;
    logic [NUM_CANDS-1:0]     cover_le;
    logic [NUM_CANDS-1:0]     cover_lt;
  } seq_prep_t;

  // one decision on its way to the output stage, before the range lengths are taken
  typedef struct packed {
    logic                          cmd_valid;
    gap_cmd_t                      cmd;
    logic [GAP_CMD_UOPS-1:0]       cmd_range;
    logic                          hold_valid;
    hold_entry_t                   hold;
    logic [GAP_UPDATES-1:0]        upd_valid;
    gap_update_t [GAP_UPDATES-1:0] upd;
    logic                          dlv_lost;
    logic                          kept_valid;
    logic [SEQ_W-1:0]              kept_start;
    logic [SEQ_W-1:0]              kept_end;
    logic [SEQ_W-1:0]              first_seq;
  } seq_gap_out_t;

  // where a packet lands inside the gap it fills
  typedef enum logic [1:0] {
    FILL_CLOSE = 2'd0,
    FILL_FRONT = 2'd1,
    FILL_BACK  = 2'd2,
    FILL_SPLIT = 2'd3
  } seq_fill_e;

  // value == base + 1, read bit by bit from the carry each bit would need, because an
  // incrementer ripples through the whole word at this clock
  function automatic logic next_word(input logic [HALF_W-1:0] value, input logic [HALF_W-1:0] base);
    logic [HALF_W-1:0] carry;
    carry = value ^ base;
    return carry[0] && (carry[HALF_W-1:1] == (base[HALF_W-2:0] & carry[HALF_W-2:0]));
  endfunction

  // 64-bit sums are split into two words with the high word selected by the low
  // word's carry, because one carry chain over 64 bits does not fit the clock. The
  // select is written as and-or so that synthesis does not share the two high
  // adders into one chain behind the carry.
  function automatic logic [SEQ_W-1:0] wide_add(input logic [SEQ_W-1:0] a,
                                                input logic [SEQ_W-1:0] b);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] high_carry;
    low = {1'b0, a[HALF_W-1:0]} + {1'b0, b[HALF_W-1:0]};
    high = a[SEQ_W-1:HALF_W] + b[SEQ_W-1:HALF_W];
    // a - ~b is a + b + 1 with two operands
    high_carry = a[SEQ_W-1:HALF_W] - ~b[SEQ_W-1:HALF_W];
    return {
      ({HALF_W{low[HALF_W]}} & high_carry) | ({HALF_W{!low[HALF_W]}} & high), low[HALF_W-1:0]
    };
  endfunction

  function automatic logic [SEQ_W-1:0] wide_sub(input logic [SEQ_W-1:0] a,
                                                input logic [SEQ_W-1:0] b);
    logic [  HALF_W:0] low;
    logic [HALF_W-1:0] high;
    logic [HALF_W-1:0] high_borrow;
    low = {1'b0, a[HALF_W-1:0]} - {1'b0, b[HALF_W-1:0]};
    high = a[SEQ_W-1:HALF_W] - b[SEQ_W-1:HALF_W];
    // a + ~b is a - b - 1 with two operands
    high_borrow = a[SEQ_W-1:HALF_W] + ~b[SEQ_W-1:HALF_W];
    return {
      ({HALF_W{low[HALF_W]}} & high_borrow) | ({HALF_W{!low[HALF_W]}} & high), low[HALF_W-1:0]
    };
  endfunction

  // 64-bit compares are taken word by word for the same reason
  function automatic logic wide_lt(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    return (a[SEQ_W-1:HALF_W] < b[SEQ_W-1:HALF_W]) ||
        ((a[SEQ_W-1:HALF_W] == b[SEQ_W-1:HALF_W]) && (a[HALF_W-1:0] < b[HALF_W-1:0]));
  endfunction

  function automatic logic wide_le(input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b);
    return (a[SEQ_W-1:HALF_W] < b[SEQ_W-1:HALF_W]) ||
        ((a[SEQ_W-1:HALF_W] == b[SEQ_W-1:HALF_W]) && (a[HALF_W-1:0] <= b[HALF_W-1:0]));
  endfunction

  function automatic elem_record_t make_record(item_kind_e kind, logic session_start,
                                               logic [7:0] flags, line_e line,
                                               logic [PORT_W-1:0] port, logic [TIME_W-1:0] stamp,
                                               logic [SEQ_W-1:0] from, logic [SEQ_W-1:0] upto);
    elem_record_t record;
    record.kind = kind;
    record.session_start = session_start;
    record.flags = flags;
    record.line = line;
    record.port = port;
    record.timestamp = stamp;
    record.seq = from;
    // the output stage turns the end into a count
    record.count = upto;
    return record;
  endfunction

  function automatic gap_uop_t make_uop(gap_op_e op, logic to_release, logic [GAP_REC_W-1:0] list,
                                        logic [GAP_REC_W-1:0] record,
                                        logic [GAP_REC_W-1:0] new_record, elem_kind_e kind,
                                        logic [ELEM_W-1:0] elem, elem_record_t content);
    gap_uop_t uop;
    uop.op = op;
    uop.to_release = to_release;
    uop.list_record = list;
    uop.record = record;
    uop.new_record = new_record;
    uop.elem_kind = kind;
    uop.elem = elem;
    uop.content = content;
    return uop;
  endfunction

  function automatic gap_update_t make_update(gap_update_e op, logic [GAP_REC_W-1:0] record,
                                              logic [TAG_W-1:0] tag, logic [GAP_REC_W-1:0] parent,
                                              logic [SEQ_W-1:0] from, logic [SEQ_W-1:0] upto);
    gap_update_t update;
    update = '0;
    update.op = op;
    update.record = record;
    update.tag = tag;
    update.parent = parent;
    update.start = from;
    update.end_seq = upto;
    return update;
  endfunction

endpackage
