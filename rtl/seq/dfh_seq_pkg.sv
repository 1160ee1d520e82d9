package dfh_seq_pkg;

  import dfh_pkg::*;

  localparam int SKEW_W = 32;
  localparam int HALF_W = SEQ_W / 2;
  localparam int QUARTER_W = SEQ_W / 4;
  localparam int OPEN_GAPS_W = 3;
  localparam int NEED_W = PACKET_CELLS_W;

  // A held segment holds fewer packets than the buffer has cells, each keeping fewer than
  // 2^COUNT_W messages, so its recovered count fits in this width.
  localparam int RECOVERED_W = CELL_W + COUNT_W;
  localparam int DISCARDED_W = RECOVERED_CHANGE_W - 1;

  // Where the lost and recovered counts of a held segment come from: the counts of up to two
  // gaps of the row that the decision read, the lost range of that decision and the packet it
  // held there. The counts are added when the next decision reads the row, so the decision
  // itself only moves these few bits.
  typedef struct packed {
    logic       first_valid;
    logic [1:0] first;
    logic       second_valid;
    logic [1:0] second;
    logic       ranged;
    logic       held;
  } seq_sum_tag_t;

  // one open gap [start, end_seq) and the held segment behind it
  typedef struct packed {
    logic [GAP_REC_W-1:0] record;
    logic [TAG_W-1:0]     tag;
    logic [SEQ_W-1:0]     start;
    logic [SEQ_W-1:0]     end_seq;
    logic [APPEND_W-1:0]  segment;
    seq_sum_tag_t         sum_tag;
    logic                 waiting;
  } seq_gap_t;

  // fields that are final when the decision stage ends
  typedef struct packed {
    logic                                         session_valid;
    logic                                         previous_valid;
    logic                                         halted;
    logic [SESSION_ID_W-1:0]                      current_id;
    logic [SESSION_ID_W-1:0]                      previous_id;
    logic [SEQ_W-1:0]                             frontier;
    logic [SEQ_W-1:0]                             high_mark;
    logic [OPEN_GAPS_W-1:0]                       open_gaps;
    seq_gap_t [GAPS_PER_CHANNEL-1:0]              gaps;
    // sequences of the markers and lost ranges held behind each gap, counted in LOST
    logic [GAPS_PER_CHANNEL-1:0][SEQ_W-1:0]       lost;
    logic [SEQ_W-1:0]                             lost_from;
    logic [SEQ_W-1:0]                             lost_upto;
    // messages of reply packets held behind each gap, counted in RECOVERED
    logic [GAPS_PER_CHANNEL-1:0][RECOVERED_W-1:0] recovered;
    logic                                         held_recovered;
    logic [COUNT_W-1:0]                           held_from;
    logic [COUNT_W-1:0]                           held_upto;
    logic [CELL_COUNT_W-1:0]                      reserved;
    logic [APPEND_W-1:0]                          appends;
    logic                                         a_seen;
    logic                                         b_seen;
    logic                                         a_stale;
    logic [TIME_W-1:0]                            last_a_ns;
    logic [TIME_W-1:0]                            last_b_ns;
    logic                                         snap_active;
    logic [SEQ_W-1:0]                             snap_cover;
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
    logic [SEQ_W-1:0]              discarded;
    logic [DISCARDED_W-1:0]        discarded_recovered;
  } seq_gap_out_t;

  // where a packet lands inside the gap it fills
  typedef enum logic [1:0] {
    FILL_CLOSE = 2'd0,
    FILL_FRONT = 2'd1,
    FILL_BACK  = 2'd2,
    FILL_SPLIT = 2'd3
  } seq_fill_e;

  // the state and compares a decision starts from, after the packet one stage ahead
  typedef struct packed {
    seq_core_t                   view;
    seq_cmp_t                    e_cmp;
    seq_cmp_t                    h_cmp;
    logic                        id_current;
    logic                        id_previous;
    logic                        fresh;
    logic                        queue_empty;
    logic                        quota_ok;
    logic                        room_ok;
    logic                        relevant;
    logic                        above_high;
    logic                        end_above_high;
    logic [GAPS_PER_CHANNEL-1:0] overlap;
    logic [1:0]                  target;
    seq_fill_e                   fill;
    logic                        run;
    logic [OPEN_GAPS_W-1:0]      far_gap;
    logic                        far_front;
    logic                        far_close;
    logic [NUM_BOUNDS-1:0]       cover_le;
    logic [NUM_BOUNDS-1:0]       cover_lt;
    logic                        cover_stale;
  } seq_look_t;

  localparam int UPD_COUNT_W = $clog2(GAP_UPDATES + 1);

  // row bounds and list steps as a decision builds them up
  typedef struct packed {
    seq_gap_t [GAPS_PER_CHANNEL-1:0]   gaps;
    logic [OPEN_GAPS_W-1:0]            open;
    logic [SEQ_W-1:0]                  frontier;
    logic [SEQ_W-1:0]                  high_mark;
    logic [APPEND_W-1:0]               appends;
    logic [NUM_BOUNDS-1:0][CAND_W-1:0] source;
    gap_uop_t [GAP_CMD_UOPS-1:0]       uops;
    logic [GAP_CMD_UOPS-1:0]           range;
    logic [GAP_UOP_COUNT_W-1:0]        count;
    gap_update_t [GAP_UPDATES-1:0]     upd;
    logic [GAP_UPDATES-1:0]            upd_valid;
    logic [UPD_COUNT_W-1:0]            upd_count;
    logic                              appended;
    logic                              markers;
    logic                              discard_last;
    logic                              discard_run;
  } seq_steps_t;

  // what a decision does with the packet
  typedef struct packed {
    logic             deliver;
    logic             hold;
    logic             marker_direct;
    logic             start_direct;
    logic             quiesce_direct;
    logic             dlv_lost;
    logic [SEQ_W-1:0] lost_start;
    logic [SEQ_W-1:0] marker_end;
    logic             kept;
    logic [SEQ_W-1:0] kept_start;
    logic [SEQ_W-1:0] kept_end;
    logic             gap_found;
    drop_reason_e     reason;
  } seq_verdict_t;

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

  // A 64-bit sum in four words, each added for both carries in and picked by the carry of the
  // word below, for sums that close a loop of one cycle. The picks are and-or, as in wide_add.
  function automatic logic [SEQ_W-1:0] wide_add_words(input logic [SEQ_W-1:0] a,
                                                      input logic [SEQ_W-1:0] b);
    logic [QUARTER_W:0] plain;
    logic [QUARTER_W:0] carried;
    logic [  SEQ_W-1:0] total;
    logic               carry;
    carry = 1'b0;
    for (int word = 0; word < 4; word++) begin
      plain = {1'b0, a[word*QUARTER_W+:QUARTER_W]} + {1'b0, b[word*QUARTER_W+:QUARTER_W]};
      // a - ~b is a + b + 1 with two operands, and the set top bit keeps the carry out
      carried = {1'b0, a[word*QUARTER_W+:QUARTER_W]} - {1'b1, ~b[word*QUARTER_W+:QUARTER_W]};
      total[word*QUARTER_W+:QUARTER_W] = ({QUARTER_W{carry}} & carried[QUARTER_W-1:0]) |
          ({QUARTER_W{!carry}} & plain[QUARTER_W-1:0]);
      carry = (carry && carried[QUARTER_W]) || (!carry && plain[QUARTER_W]);
    end
    return total;
  endfunction

  // a + b + upto - from, reduced in carry-save form ahead of one sum in four words, with the one
  // that completes the negated start in the free low bit of a carry word
  function automatic logic [SEQ_W-1:0] wide_add_range(
      input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b, input logic [SEQ_W-1:0] upto,
      input logic [SEQ_W-1:0] from, input logic ranged);
    logic [SEQ_W-1:0] sum;
    logic [SEQ_W-1:0] carry;
    logic [SEQ_W-1:0] minus;
    logic [SEQ_W-1:0] step_sum;
    logic [SEQ_W-1:0] step_carry;
    minus = ranged ? ~from : '0;
    sum = a ^ b ^ upto;
    carry = ((a & b) | (a & upto) | (b & upto)) << 1;
    step_sum = sum ^ carry ^ minus;
    step_carry = ((sum & carry) | (sum & minus) | (carry & minus)) << 1;
    step_carry[0] = ranged;
    return wide_add_words(step_sum, step_carry);
  endfunction

  // a + b + c + d, reduced in carry-save form ahead of one split sum
  function automatic logic [SEQ_W-1:0] wide_add_four(
      input logic [SEQ_W-1:0] a, input logic [SEQ_W-1:0] b, input logic [SEQ_W-1:0] c,
      input logic [SEQ_W-1:0] d);
    logic [SEQ_W-1:0] sum;
    logic [SEQ_W-1:0] carry;
    logic [SEQ_W-1:0] step_sum;
    logic [SEQ_W-1:0] step_carry;
    sum = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    step_sum = sum ^ carry ^ d;
    step_carry = ((sum & carry) | (sum & d) | (carry & d)) << 1;
    return wide_add(step_sum, step_carry);
  endfunction

  // a + b + c for a recovered count, reduced in carry-save form ahead of a sum in two words, the
  // high one picked by the low word's carry, because the count closes a loop of one cycle
  function automatic logic [RECOVERED_W-1:0] recovered_add(input logic [RECOVERED_W-1:0] a,
                                                           input logic [RECOVERED_W-1:0] b,
                                                           input logic [RECOVERED_W-1:0] c);
    logic [        RECOVERED_W-1:0] sum;
    logic [        RECOVERED_W-1:0] carry;
    logic [              COUNT_W:0] low;
    logic [RECOVERED_W-COUNT_W-1:0] high;
    logic [RECOVERED_W-COUNT_W-1:0] high_carry;
    sum = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) << 1;
    low = {1'b0, sum[COUNT_W-1:0]} + {1'b0, carry[COUNT_W-1:0]};
    high = sum[RECOVERED_W-1:COUNT_W] + carry[RECOVERED_W-1:COUNT_W];
    high_carry = sum[RECOVERED_W-1:COUNT_W] - ~carry[RECOVERED_W-1:COUNT_W];
    return {
      ({(RECOVERED_W - COUNT_W) {low[COUNT_W]}} & high_carry) |
          ({(RECOVERED_W - COUNT_W) {!low[COUNT_W]}} & high),
      low[COUNT_W-1:0]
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

  // the outcome seen by a packet with no decision of its channel ahead
  function automatic seq_outcome_t plain_outcome();
    seq_outcome_t outcome;
    outcome = '0;
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      outcome.source[bound] = CAND_W'(bound);
    end
    return outcome;
  endfunction

  // list steps

  // a row is read only for its bounds, gaps and appends
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic seq_steps_t first_steps(input seq_core_t view);
    seq_steps_t steps;
    steps = '0;
    steps.gaps = view.gaps;
    steps.open = view.open_gaps;
    steps.frontier = view.frontier;
    steps.high_mark = view.high_mark;
    steps.appends = view.appends;
    for (int bound = 0; bound < NUM_BOUNDS; bound++) begin
      steps.source[bound] = CAND_W'(bound);
    end
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      steps.gaps[gap].sum_tag = '{first_valid: 1'b1, first: 2'(gap), default: '0};
    end
    return steps;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic seq_steps_t add_step(input seq_steps_t steps, input gap_uop_t uop,
                                          input logic range);
    steps.uops[steps.count] = uop;
    steps.range[steps.count] = range;
    steps.count = steps.count + 1'b1;
    return steps;
  endfunction

  function automatic seq_steps_t add_update(input seq_steps_t steps, input gap_update_t update);
    steps.upd[steps.upd_count[UPD_COUNT_W-2:0]] = update;
    steps.upd_valid[steps.upd_count[UPD_COUNT_W-2:0]] = 1'b1;
    steps.upd_count = steps.upd_count + 1'b1;
    return steps;
  endfunction

  // a gap is read only for its record, tag and bounds
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gap_update_t close_update(input seq_gap_t gap);
    return make_update(GUPD_CLOSE, gap.record, gap.tag, '0, gap.start, gap.end_seq);
  endfunction

  function automatic gap_update_t change_update(input seq_gap_t gap);
    return make_update(GUPD_CHANGE, gap.record, gap.tag, '0, gap.start, gap.end_seq);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // the first count gaps leave as markers, and their records and segments are returned
  function automatic seq_steps_t close_gaps(
      input seq_steps_t steps, input seq_gap_t [GAPS_PER_CHANNEL-1:0] gaps,
      input logic [OPEN_GAPS_W-1:0] count, input logic [7:0] flags, input line_e line,
      input logic [PORT_W-1:0] port, input logic [TIME_W-1:0] stamp);
    for (int gap = 0; gap < GAPS_PER_CHANNEL; gap++) begin
      if (OPEN_GAPS_W'(gap) < count) begin
        steps = add_step(
            steps,
            make_uop(
                GOP_CLOSE,
                1'b1,
                '0,
                gaps[gap].record,
                '0,
                ELEM_GAP,
                ELEM_GAP_BASE + ELEM_W'(gaps[gap].record),
                make_record(
                    ITEM_MARKER, 1'b0, flags, line, port, stamp, gaps[gap].start, gaps[gap].end_seq)
            ),
            1'b1
        );
        steps.appends = steps.appends + 1'b1 + gaps[gap].segment;
        steps = add_update(steps, close_update(gaps[gap]));
        steps.appended = 1'b1;
        steps.markers = 1'b1;
      end
    end
    return steps;
  endfunction

  // One element at the queue tail when no gap lies ahead, else behind gap ahead - 1, whose
  // segment becomes grown. The caller adds to the segment from the row as read, so that no
  // carry chain follows the choice of the gap.
  function automatic seq_steps_t append_elem(
      input seq_steps_t steps, input logic [OPEN_GAPS_W-1:0] ahead, input elem_kind_e kind,
      input logic [ELEM_W-1:0] elem, input elem_record_t content, input logic range,
      input logic [APPEND_W-1:0] grown);
    steps = add_step(
        steps,
        make_uop(
            GOP_APPEND,
            ahead == '0,
            (ahead == '0) ? '0 : steps.gaps[ahead-1].record,
            '0,
            '0,
            kind,
            elem,
            content
        ),
        range
    );
    if (ahead == '0) begin
      steps.appends  = steps.appends + 1'b1;
      steps.appended = 1'b1;
    end else begin
      steps.gaps[ahead-1].segment = grown;
      if (kind == ELEM_HELD) begin
        steps.gaps[ahead-1].sum_tag.held = 1'b1;
      end
    end
    return steps;
  endfunction

  // a lost range from the high mark up to upto, as a marker in a control element behind the last gap
  function automatic seq_steps_t append_lost(
      input seq_steps_t steps, input logic [CTRL_W-1:0] ctrl, input line_e line,
      input logic [PORT_W-1:0] port, input logic [TIME_W-1:0] stamp, input logic [SEQ_W-1:0] upto,
      input logic [APPEND_W-1:0] grown);
    if (steps.open != '0) begin
      steps.gaps[steps.open-1].sum_tag.ranged = 1'b1;
    end
    return append_elem(
        steps,
        steps.open,
        ELEM_CTRL,
        ELEM_CTRL_BASE + ELEM_W'(ctrl),
        make_record(
            ITEM_MARKER, 1'b0, '0, line, port, stamp, steps.high_mark, upto
        ),
        1'b1,
        grown
    );
  endfunction

  // a new last gap from the high mark up to end_seq
  function automatic seq_steps_t open_gap(
      input seq_steps_t steps, input logic [GAP_REC_W-1:0] record, input logic [TAG_W-1:0] tag,
      input logic [SEQ_W-1:0] end_seq, input logic [APPEND_W-1:0] segment,
      input logic [CAND_W-1:0] end_source);
    steps.gaps[steps.open] = '{
        record: record,
        tag: tag,
        start: steps.high_mark,
        end_seq: end_seq,
        segment: segment,
        sum_tag: '0,
        waiting: 1'b0
    };
    steps.source[BOUND_START+int'(steps.open)] = steps.source[BOUND_H];
    steps.source[BOUND_END+int'(steps.open)] = end_source;
    steps = add_update(steps, make_update(GUPD_OPEN, record, tag, '0, steps.high_mark, end_seq));
    steps.open = steps.open + 1'b1;
    return steps;
  endfunction

  // the last gap's held segment is discarded and the gap ends at end_seq
  function automatic seq_steps_t discard_last(
      input seq_steps_t steps, input logic [SEQ_W-1:0] end_seq, input logic [APPEND_W-1:0] segment,
      input logic [CAND_W-1:0] end_source);
    steps = add_step(
        steps,
        make_uop(
            GOP_DISCARD, 1'b0, '0, steps.gaps[steps.open-1].record, '0, ELEM_NONE, '0, '0
        ),
        1'b0
    );
    steps.gaps[steps.open-1].end_seq = end_seq;
    steps.gaps[steps.open-1].segment = segment;
    steps.gaps[steps.open-1].sum_tag = '0;
    steps.discard_last = 1'b1;
    steps.source[BOUND_END+int'(steps.open)-1] = end_source;
    steps = add_update(steps, change_update(steps.gaps[steps.open-1]));
    return steps;
  endfunction

  // gap index leaves the row, the ones behind it move up and E follows the first one left
  function automatic seq_steps_t remove_gap(input seq_steps_t steps, input logic [1:0] index);
    for (int gap = 0; gap < GAPS_PER_CHANNEL - 1; gap++) begin
      if (gap >= int'(index)) begin
        steps.gaps[gap] = steps.gaps[gap+1];
        steps.source[BOUND_START+gap] = steps.source[BOUND_START+gap+1];
        steps.source[BOUND_END+gap] = steps.source[BOUND_END+gap+1];
      end
    end
    steps.gaps[GAPS_PER_CHANNEL-1] = '0;
    steps.open = steps.open - 1'b1;
    if (index == '0) begin
      if (steps.open == '0) begin
        steps.frontier = steps.high_mark;
        steps.source[BOUND_E] = steps.source[BOUND_H];
      end else begin
        steps.frontier = steps.gaps[0].start;
        steps.source[BOUND_E] = steps.source[BOUND_START];
      end
    end
    return steps;
  endfunction

endpackage
