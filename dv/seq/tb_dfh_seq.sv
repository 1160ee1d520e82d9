module tb_dfh_seq;

  import dfh_pkg::*;

  localparam int LATENCY = 6;
  localparam int DECISION = 3;
  localparam int DECISION_LAG = LATENCY - DECISION;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam longint unsigned TWO_32 = 64'h1_0000_0000;

  logic                              clk;
  logic                              rst_n;
  logic                              init_done;
  logic                              pkt_valid;
  seq_pkt_t                          pkt;
  logic                              dec_valid;
  port_decision_t                    dec;
  logic                              dlv_valid;
  dlv_entry_t                        dlv;
  logic                              cnt_valid;
  cnt_event_t                        cnt;
  logic                              status_valid;
  chan_status_t                      status;
  logic                              halt_valid;
  logic           [   CHANNEL_W-1:0] halt_channel;
  logic           [            13:0] watermark;
  logic                              cell_valid;
  logic           [      CELL_W-1:0] cell_offer;
  logic                              cell_take;
  logic                              rec_valid;
  logic           [   GAP_REC_W-1:0] rec;
  logic           [       TAG_W-1:0] rec_tag;
  logic                              rec_take;
  logic                              ctrl_valid;
  logic           [      CTRL_W-1:0] ctrl;
  logic                              ctrl_take;
  logic                              ctrl_second_valid;
  logic           [      CTRL_W-1:0] ctrl_second;
  logic                              ctrl_second_take;
  logic                              gap_rd_valid;
  logic           [   CHANNEL_W-1:0] gap_rd_channel;
  logic           [    APPEND_W-1:0] pop_data;
  logic                              pop_valid;
  logic           [   CHANNEL_W-1:0] pop_channel;
  logic           [CELL_COUNT_W-1:0] freed_data;
  logic           [CELL_COUNT_W-1:0] freed_total_data;
  logic                              gap_cmd_valid;
  gap_cmd_t                          gap_cmd;
  logic                              hold_valid;
  hold_entry_t                       hold_out;
  logic           [ GAP_UPDATES-1:0] gap_upd_valid;
  gap_update_t    [ GAP_UPDATES-1:0] gap_upd;

  dfh_seq dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .o_init_done     (init_done),
      .i_pkt_valid     (pkt_valid),
      .i_pkt           (pkt),
      .o_dec_valid     (dec_valid),
      .o_dec           (dec),
      .o_dlv_valid     (dlv_valid),
      .o_dlv           (dlv),
      .o_cnt_valid     (cnt_valid),
      .o_cnt           (cnt),
      .o_status_valid  (status_valid),
      .o_status        (status),
      .o_halt_valid    (halt_valid),
      .o_halt_channel  (halt_channel),
      .i_watermark     (watermark),
      .i_cell_valid    (cell_valid),
      .i_cell          (cell_offer),
      .o_cell_take     (cell_take),
      .i_rec_valid     (rec_valid),
      .i_rec           (rec),
      .i_rec_tag       (rec_tag),
      .o_rec_take      (rec_take),
      .i_ctrl_valid    (ctrl_valid),
      .i_ctrl          (ctrl),
      .o_ctrl_take     (ctrl_take),
      .i_ctrl_second_valid(ctrl_second_valid),
      .i_ctrl_second   (ctrl_second),
      .o_ctrl_second_take(ctrl_second_take),
      .o_gap_rd_valid  (gap_rd_valid),
      .o_gap_rd_channel(gap_rd_channel),
      .i_pop_count     (pop_data),
      .i_freed_cells   (freed_data),
      .i_freed_total   (freed_total_data),
      .i_pop_valid     (pop_valid),
      .i_pop_channel   (pop_channel),
      .o_gap_cmd_valid (gap_cmd_valid),
      .o_gap_cmd       (gap_cmd),
      .o_hold_valid    (hold_valid),
      .o_hold          (hold_out),
      .o_gap_upd_valid (gap_upd_valid),
      .o_gap_upd       (gap_upd)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // cycle count and watchdog
  longint cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
  end

  // channel model, written from the sequencing rules
  typedef struct {
    longint unsigned start;
    longint unsigned stop;
    int record;
    int tag;
    logic [APPEND_W-1:0] segment;
    bit marked;
    longint unsigned lost;
    longint unsigned recovered;
    bit waiting;
  } model_gap_t;

  typedef struct {
    bit session_valid;
    bit previous_valid;
    bit halted;
    bit a_seen;
    bit b_seen;
    bit a_stale;
    logic [SESSION_ID_W-1:0] current_id;
    logic [SESSION_ID_W-1:0] previous_id;
    longint unsigned frontier;
    longint unsigned high;
    int open;
    model_gap_t gaps[GAPS_PER_CHANNEL];
    logic [APPEND_W-1:0] appends;
    logic [CELL_COUNT_W-1:0] reserved;
    longint unsigned last_a_ns;
    longint unsigned last_b_ns;
    longint unsigned last_a_seq;
    longint unsigned last_b_seq;
    logic [31:0] skew_ns;
    bit snap_active;
    longint unsigned snap_cover;
  } model_state_t;

  model_state_t model[NUM_CHANNELS];
  chan_cfg_t cfg[NUM_CHANNELS];
  bit seq64[NUM_CHANNELS];
  bit seq64_reply[NUM_CHANNELS];
  bit per_message[NUM_CHANNELS];

  typedef struct {
    longint due;
    port_decision_t value;
    seq_pkt_t pkt;
    longint unsigned frontier;
  } exp_dec_t;
  typedef struct {
    longint due;
    dlv_entry_t value;
  } exp_dlv_t;
  typedef struct {
    longint due;
    cnt_event_t value;
  } exp_cnt_t;
  typedef struct {
    longint due;
    chan_status_t value;
  } exp_status_t;
  typedef struct {
    longint due;
    logic [CHANNEL_W-1:0] value;
  } exp_halt_t;
  typedef struct {
    longint   due;
    gap_cmd_t value;
  } exp_cmd_t;
  typedef struct {
    longint due;
    hold_entry_t value;
  } exp_hold_t;
  typedef struct {
    longint due;
    logic [GAP_UPDATES-1:0] valid;
    gap_update_t value[GAP_UPDATES];
  } exp_upd_t;

  exp_dec_t exp_dec[$];
  exp_dlv_t exp_dlv[$];
  exp_cnt_t exp_cnt[$];
  exp_status_t exp_status[$];
  exp_halt_t exp_halt[$];
  exp_cmd_t exp_cmd[$];
  exp_hold_t exp_hold[$];
  exp_upd_t exp_upd[$];

  longint checked_dec;
  longint checked_dlv;
  longint checked_cmd;
  longint delivered;
  longint markers;
  longint duplicates;
  longint stale_drops;
  longint line_drops;
  longint trims;
  longint restarts;
  longint halts;
  longint skews;
  longint holds;
  longint opens;
  longint fills[4];
  longint runs;
  longint marked_runs;
  longint last_pop_empties;
  longint unsigned lost_sum[NUM_CHANNELS];
  longint unsigned recovered_sum[NUM_CHANNELS];
  longint full_commands;
  longint merges;
  longint queued_lost;
  longint start_lost;
  longint no_room;
  longint refused_extends;
  longint refused_opens;
  longint refused_merges;
  longint refused_runs;
  longint timer_markers;
  longint stale_timers;
  longint snapshot_waits;
  longint snap_session;
  longint snap_early;
  longint snap_stale;
  longint snap_inactive;
  longint snap_delivered;
  longint snap_held;
  longint snap_no_room;
  longint snap_no_ctrl;
  longint snap_unchanged;
  longint snap_covered;
  longint snap_straddle;
  longint snap_cover_stale;

  // the two slots ahead of the one being modelled, because a 4-byte last-applied sequence is
  // widened against E as read, before their decisions, and a begin ahead lends its cover
  longint hist_due[2];
  int hist_channel[2];
  longint unsigned hist_frontier[2];
  bit hist_begin[2];
  bit hist_cover_set[2];

  // offers from dfh_buf and dfh_gap, decided ahead for each decision cycle
  typedef struct {
    bit cell_valid;
    logic [CELL_W-1:0] first_cell;
    bit rec_valid;
    logic [GAP_REC_W-1:0] rec;
    logic [TAG_W-1:0] rec_tag;
    bit ctrl_valid;
    logic [CTRL_W-1:0] ctrl;
    bit ctrl_second_valid;
    logic [CTRL_W-1:0] ctrl_second;
  } offer_t;
  typedef struct {
    bit first_cell;
    bit rec;
    bit ctrl;
    bit ctrl_second;
  } take_t;

  offer_t offer_at[longint];
  take_t take_at[longint];
  int cell_pct;
  int rec_pct;
  int ctrl_pct;
  int free_recs[$];
  logic [TAG_W-1:0] rec_tag_of[NUM_GAP_RECORDS];
  logic [CELL_W-1:0] next_cell;
  logic [CTRL_W-1:0] next_ctrl;

  function automatic offer_t make_offer();
    offer_t o;
    o.cell_valid = $urandom_range(0, 99) < cell_pct;
    o.first_cell = next_cell;
    o.rec_valid = ($urandom_range(0, 99) < rec_pct) && (free_recs.size() != 0);
    o.rec = (free_recs.size() != 0) ? GAP_REC_W'(free_recs[0]) : '0;
    o.rec_tag = rec_tag_of[o.rec];
    o.ctrl_valid = $urandom_range(0, 99) < ctrl_pct;
    o.ctrl = next_ctrl;
    o.ctrl_second_valid = o.ctrl_valid && ($urandom_range(0, 99) < ctrl_pct);
    o.ctrl_second = next_ctrl + 1'b1;
    return o;
  endfunction

  // a record returns to the pool with a new tag, so expiries naming the old one are stale
  function automatic void free_record(int record);
    rec_tag_of[record] = rec_tag_of[record] + 1'b1;
    free_recs.push_back(record);
  endfunction

  // dfh_gap's pop and freed counts, which trail what the commands made visible
  logic [APPEND_W-1:0] pops[NUM_CHANNELS];
  logic [APPEND_W-1:0] visible_appends[NUM_CHANNELS];
  logic [CELL_COUNT_W-1:0] freed[NUM_CHANNELS];
  logic [CELL_COUNT_W-1:0] visible_reserved[NUM_CHANNELS];
  logic [CELL_COUNT_W-1:0] freed_total;
  logic [CELL_COUNT_W-1:0] reserved_total;
  int pop_pct;
  int pop_at[longint];
  logic [APPEND_W-1:0] planned_pops[NUM_CHANNELS];
  int busy[$];
  bit busy_flag[NUM_CHANNELS];
  typedef struct {
    longint due;
    int channel;
    int appends;
    int cells;
  } pending_t;
  pending_t pending[$];

  // nearest non-negative value to the frontier with the same low word, the larger on a tie
  function automatic longint unsigned widen(longint unsigned frontier, logic [31:0] low);
    longint unsigned middle;
    longint unsigned best;
    longint unsigned best_distance;
    longint unsigned candidate;
    longint unsigned distance;
    middle = {frontier[63:32], low};
    best = middle;
    best_distance = (middle > frontier) ? middle - frontier : frontier - middle;
    for (int step = 0; step < 2; step++) begin
      if (step == 0) begin
        if (frontier[63:32] == 32'hFFFF_FFFF) continue;
        candidate = middle + TWO_32;
      end else begin
        if (frontier[63:32] == 0) continue;
        candidate = middle - TWO_32;
      end
      distance = (candidate > frontier) ? candidate - frontier : frontier - candidate;
      if ((distance < best_distance) || ((distance == best_distance) && (candidate > best))) begin
        best = candidate;
        best_distance = distance;
      end
    end
    return best;
  endfunction

  function automatic longint unsigned first_of(seq_pkt_t p, longint unsigned frontier);
    if (p.seq_64) return p.seq;
    return widen(frontier, p.seq[31:0]);
  endfunction

  function automatic dlv_entry_t entry_base(seq_pkt_t p);
    dlv_entry_t entry;
    entry = '0;
    entry.channel = p.channel;
    entry.class_id = p.cfg.class_id;
    entry.dest_stream = p.cfg.dest_stream;
    entry.dest_ring = p.cfg.dest_ring;
    entry.ring = p.cfg.ring;
    return entry;
  endfunction

  function automatic void expect_dlv(dlv_entry_t entry, longint due);
    exp_dlv_t item;
    item.due   = due;
    item.value = entry;
    exp_dlv.push_back(item);
  endfunction

  function automatic void marker_entry(seq_pkt_t p, longint unsigned first, longint unsigned count,
                                       bit start, longint due);
    dlv_entry_t entry;
    entry = entry_base(p);
    entry.kind = ITEM_MARKER;
    entry.port = p.port;
    entry.tag = p.tag;
    entry.line = p.line;
    entry.session_start = start;
    entry.timestamp = p.timestamp;
    entry.seq = first;
    entry.count = count;
    expect_dlv(entry, due);
    markers++;
  endfunction

  // the decision being built for one slot
  gap_cmd_t cmd_now;
  gap_update_t upd_now[GAP_UPDATES];
  logic [GAP_UPDATES-1:0] upd_mask_now;
  longint unsigned lost_now;
  longint unsigned recovered_gone;

  function automatic void begin_slot(seq_pkt_t p);
    cmd_now = '0;
    cmd_now.channel = p.channel;
    cmd_now.class_id = p.cfg.class_id;
    cmd_now.dest_stream = p.cfg.dest_stream;
    cmd_now.dest_ring = p.cfg.dest_ring;
    cmd_now.ring = p.cfg.ring;
    upd_mask_now = '0;
    for (int index = 0; index < GAP_UPDATES; index++) upd_now[index] = '0;
    lost_now = 0;
    recovered_gone = 0;
  endfunction

  function automatic elem_record_t range_record(seq_pkt_t p, item_kind_e kind, bit start, int flag,
                                                longint unsigned from, longint unsigned upto);
    elem_record_t record;
    record = '0;
    record.kind = kind;
    record.session_start = start;
    if (flag >= 0) record.flags[flag] = 1'b1;
    record.line = p.line;
    record.port = p.port;
    record.timestamp = p.timestamp;
    record.seq = from;
    record.count = upto - from;
    if (kind == ITEM_MARKER) lost_now += upto - from;
    return record;
  endfunction

  function automatic void add_step(gap_op_e op, bit to_release, int list, int record,
                                   int new_record, elem_kind_e kind, int elem,
                                   elem_record_t content = '0);
    gap_uop_t uop;
    if (cmd_now.uop_count >= GAP_CMD_UOPS)
      $fatal(1, "model built more than %0d steps", GAP_CMD_UOPS);
    uop.op = op;
    uop.to_release = to_release;
    uop.list_record = GAP_REC_W'(list);
    uop.record = GAP_REC_W'(record);
    uop.new_record = GAP_REC_W'(new_record);
    uop.elem_kind = kind;
    uop.elem = ELEM_W'(elem);
    uop.content = content;
    cmd_now.uops[cmd_now.uop_count] = uop;
    cmd_now.uop_count++;
  endfunction

  function automatic void add_update(seq_pkt_t p, gap_update_e op, int record, int tag, int parent,
                                     longint unsigned from, longint unsigned upto);
    int index;
    index = $countones(upd_mask_now);
    if (index >= GAP_UPDATES) $fatal(1, "model built more than %0d updates", GAP_UPDATES);
    upd_now[index] = '0;
    upd_now[index].op = op;
    upd_now[index].channel = p.channel;
    upd_now[index].record = GAP_REC_W'(record);
    upd_now[index].tag = TAG_W'(tag);
    upd_now[index].parent = GAP_REC_W'(parent);
    upd_now[index].start = from;
    upd_now[index].end_seq = upto;
    upd_now[index].cfg = p.cfg;
    upd_mask_now[index] = 1'b1;
  endfunction

  // one gap leaves as a marker into the segment before it or the release queue
  function automatic void gap_to_marker(seq_pkt_t p, ref model_state_t st, input int k, int flag);
    model_gap_t g;
    g = st.gaps[k];
    add_step(GOP_CLOSE, k == 0, (k == 0) ? 0 : st.gaps[k-1].record, g.record, 0, ELEM_GAP,
             int'(ELEM_GAP_BASE) + g.record, range_record(p, ITEM_MARKER, 0, flag, g.start, g.stop
             ));
    add_update(p, GUPD_CLOSE, g.record, g.tag, 0, g.start, g.stop);
    if (k == 0) st.appends += 1 + g.segment;
    else begin
      st.gaps[k-1].segment += 1 + g.segment;
      st.gaps[k-1].marked = 1;
      st.gaps[k-1].lost += g.lost + (g.stop - g.start);
      st.gaps[k-1].recovered += g.recovered;
    end
    remove_gap(st, k);
    free_record(g.record);
  endfunction

  // a packet runs through gap k when it covers the rest of the gap and the whole held segment
  // behind it, whatever the segment holds
  function automatic bit runs_through(model_state_t st, int k, longint unsigned last);
    longint unsigned segment_end;
    if (k >= st.open) return 0;
    segment_end = (k + 1 < st.open) ? st.gaps[k+1].start : st.high;
    return (last > st.gaps[k].stop) && (last >= segment_end);
  endfunction

  // the messages that a held reply packet adds to its segment
  function automatic longint unsigned reply_messages(seq_pkt_t p, longint unsigned kept_start,
                                                     longint unsigned kept_end);
    if ((p.line == LINE_RETRANS) || (p.line == LINE_SNAPSHOT)) return kept_end - kept_start;
    return 0;
  endfunction

  // a held segment is discarded, and what it held leaves LOST and RECOVERED
  function automatic void discard_segment(inout model_gap_t g);
    lost_now -= g.lost;
    recovered_gone += g.recovered;
    g.lost = 0;
    g.recovered = 0;
    g.marked = 0;
  endfunction

  function automatic void remove_gap(ref model_state_t st, input int k);
    for (int index = k; index < GAPS_PER_CHANNEL - 1; index++) st.gaps[index] = st.gaps[index+1];
    st.gaps[GAPS_PER_CHANNEL-1] = '{default: 0};
    st.open--;
    if (k == 0) st.frontier = (st.open == 0) ? st.high : st.gaps[0].start;
  endfunction

  function automatic void finish_slot(seq_pkt_t p, longint due, logic [SESSION_ID_W-1:0] session,
                                      bit cell_taken, hold_entry_t hold_entry);
    exp_cmd_t  c;
    exp_hold_t h;
    exp_upd_t  u;
    if (cmd_now.uop_count == GAP_CMD_UOPS) full_commands++;
    if (cmd_now.uop_count != 0) begin
      c.due   = due;
      c.value = cmd_now;
      exp_cmd.push_back(c);
      checked_cmd++;
    end
    if (cell_taken) begin
      h.due   = due;
      h.value = hold_entry;
      exp_hold.push_back(h);
    end
    if (upd_mask_now != 0) begin
      u.due   = due;
      u.valid = upd_mask_now;
      for (int index = 0; index < GAP_UPDATES; index++) begin
        u.value[index] = upd_now[index];
        u.value[index].session_id = session;
      end
      exp_upd.push_back(u);
    end
  endfunction

  function automatic void make_visible(int channel, longint due, logic [APPEND_W-1:0] old_appends,
                                       logic [APPEND_W-1:0] new_appends, int cells);
    pending_t item;
    if ((old_appends == new_appends) && (cells == 0)) return;
    item.due = due;
    item.channel = channel;
    item.appends = int'(APPEND_W'(new_appends - old_appends));
    item.cells = cells;
    pending.push_back(item);
    if (!busy_flag[channel]) begin
      busy_flag[channel] = 1;
      busy.push_back(channel);
    end
  endfunction

  // one input slot through the model
  function automatic void model_step(seq_pkt_t p, longint due);
    model_state_t st;
    exp_dec_t d;
    exp_cnt_t c;
    exp_status_t s;
    exp_halt_t h;
    dlv_entry_t entry;
    hold_entry_t hold_entry;
    offer_t o;
    take_t tk;
    bit fresh;
    bit line_drop;
    bit start;
    bit restart;
    bit sequenced;
    bit start_queued;
    bit start_direct;
    bit queue_empty;
    bit can_hold;
    bit rec_ok;
    bit ctrl_left;
    logic [CTRL_W-1:0] ctrl_lost;
    bit deliver;
    bit hold;
    bit gap_found;
    bit in_gap;
    bit extended;
    bit runs_on;
    bit run_refused;
    bit markers_made;
    bit kept;
    int closed;
    int target;
    int need;
    longint unsigned first;
    longint unsigned last;
    longint unsigned start_seq;
    longint unsigned kept_start;
    longint unsigned kept_end;
    longint signed since_a;
    logic [APPEND_W-1:0] appends_before;
    logic [CELL_COUNT_W-1:0] held;
    logic [CELL_COUNT_W-1:0] held_total;
    int limit;
    longint unsigned e_read;
    bit cover_stale;

    st = model[p.channel];
    appends_before = st.appends;

    // E as read by the slot, and a refused begin packet one slot ahead
    e_read = st.frontier;
    if ((hist_due[0] == due - 1) && (hist_channel[0] == int'(p.channel))) e_read = hist_frontier[0];
    if ((hist_due[1] == due - 2) && (hist_channel[1] == int'(p.channel))) e_read = hist_frontier[1];
    cover_stale = (hist_due[0] == due - 1) && (hist_channel[0] == int'(p.channel)) && hist_begin[0] &&
        !hist_cover_set[0];
    hist_due[1] = hist_due[0];
    hist_channel[1] = hist_channel[0];
    hist_frontier[1] = hist_frontier[0];
    hist_begin[1] = hist_begin[0];
    hist_cover_set[1] = hist_cover_set[0];
    hist_due[0] = due;
    hist_channel[0] = int'(p.channel);
    hist_frontier[0] = st.frontier;
    hist_begin[0] = (p.kind == EVENT_NONE) && p.hit && !p.malformed && p.cfg.enable &&
        (p.line == LINE_SNAPSHOT) && p.snap_begin && (p.cfg.recovery_mode == RECOVERY_SNAPSHOT);
    hist_cover_set[0] = 0;
    o = offer_at.exists(due - DECISION_LAG) ? offer_at[due-DECISION_LAG] : '{default: 0};
    tk = '{default: 0};
    begin_slot(p);
    queue_empty  = (st.appends == seen_pops(p.channel, due - LATENCY));
    // a queue of one emptied by the pop reported in the decision cycle itself
    if (queue_empty && (pop_at.exists(due - LATENCY + 2) && (pop_at[due-LATENCY+2] == p.channel)))
      last_pop_empties++;
    markers_made = 0;

    if (p.kind == EVENT_STATUS_READ) begin
      s.due = due;
      s.value.channel = p.channel;
      s.value.frontier = st.frontier;
      s.value.high_mark = st.high;
      s.value.skew_ns = st.skew_ns;
      s.value.last_a_ns = st.last_a_ns[31:0];
      s.value.last_b_ns = st.last_b_ns[31:0];
      s.value.open_gaps = 3'(st.open);
      s.value.session_valid = st.session_valid;
      s.value.quiesced = !p.cfg.enable;
      s.value.halted = st.halted;
      s.value.a_stale = st.a_stale;
      exp_status.push_back(s);
      return;
    end
    if (p.kind == EVENT_QUIESCE) begin
      bit had_gaps;
      had_gaps = st.open != 0;
      while (st.open != 0) gap_to_marker(p, st, 0, FLAG_QUIESCE);
      if ((queue_empty && !had_gaps) || !o.ctrl_valid) begin
        entry = entry_base(p);
        entry.kind = ITEM_QUIESCE;
        expect_dlv(entry, due);
      end else begin
        add_step(GOP_APPEND, 1, 0, 0, 0, ELEM_CTRL, int'(ELEM_CTRL_BASE) + o.ctrl, range_record(
                 p, ITEM_QUIESCE, 0, -1, 0, 0));
        st.appends++;
        tk.ctrl = 1;
      end
      st.frontier = st.high;
      st.snap_active = 0;
      if (had_gaps) begin
        c.due = due;
        c.value = '0;
        c.value.channel = p.channel;
        c.value.line = p.line;
        c.value.lost = lost_now;
        exp_cnt.push_back(c);
        lost_sum[p.channel] += c.value.lost;
      end
    end
    if (p.kind == EVENT_TIMER) begin
      bit wanted;
      int k;
      expire_reason_e why;
      why = expire_reason_e'(p.event_arg[9:8]);
      wanted = (why == EXPIRE_BOUND) || (why == EXPIRE_RETRY_LIMIT) ||
          ((why == EXPIRE_LINE_WAIT) && (p.cfg.recovery_mode == RECOVERY_MARK_LOST));
      k = -1;
      for (int index = 0; index < st.open; index++) begin
        if ((st.gaps[index].record == p.gap_record) && (TAG_W'(st.gaps[index].tag) ==
                                                        p.event_arg[TAG_W-1:0]))
          k = index;
      end
      if (wanted && (k >= 0)) begin
        gap_to_marker(p, st, k, (why == EXPIRE_BOUND) ? FLAG_GAP_BOUND : -1);
        timer_markers++;
        c.due = due;
        c.value = '0;
        c.value.channel = p.channel;
        c.value.line = p.line;
        c.value.lost = lost_now;
        exp_cnt.push_back(c);
        lost_sum[p.channel] += c.value.lost;
      end else if ((why == EXPIRE_SNAPSHOT_WAIT) && (k >= 0)) begin
        st.gaps[k].waiting = 1;
        snapshot_waits++;
      end else begin
        stale_timers++;
      end
    end
    if (p.kind == EVENT_CHANNEL_RESET) begin
      logic [APPEND_W-1:0] appends;
      logic [CELL_COUNT_W-1:0] reserved;
      bit had_gaps;
      had_gaps = st.open != 0;
      while (st.open != 0) gap_to_marker(p, st, 0, FLAG_SESSION_END);
      appends = st.appends;
      reserved = st.reserved;
      st = '{default: 0};
      st.appends = appends;
      st.reserved = reserved;
      if (had_gaps) begin
        c.due = due;
        c.value = '0;
        c.value.channel = p.channel;
        c.value.line = p.line;
        c.value.lost = lost_now;
        exp_cnt.push_back(c);
        lost_sum[p.channel] += c.value.lost;
      end
    end
    if (p.kind != EVENT_NONE) begin
      if (tk.ctrl) next_ctrl++;
      take_at[due-DECISION_LAG] = tk;
      finish_slot(p, due, st.current_id, 0, '0);
      make_visible(p.channel, due, appends_before, st.appends, 0);
      model[p.channel] = st;
      return;
    end

    d.due = due;
    d.pkt = p;
    d.frontier = st.frontier;
    d.value.port = p.port;
    d.value.tag = p.tag;
    d.value.action = ACTION_DROP;
    d.value.reason = DROP_NONE;

    if (!p.hit || !p.cfg.enable || st.halted || p.malformed) begin
      d.value.reason = !p.hit ? DROP_LOOKUP_MISS : ((!p.cfg.enable || st.halted) ? DROP_DISABLED :
          DROP_MALFORMED);
      exp_dec.push_back(d);
      take_at[due-DECISION_LAG] = tk;
      return;
    end

    c.due = due;
    c.value = '0;
    c.value.channel = p.channel;
    c.value.packet = 1'b1;
    c.value.line = p.line;

    // cells the packet would hold, against the quota and the watermark
    need = (32 + int'(p.payload_len) + 255) / 256;
    held = st.reserved - freed[p.channel];
    held_total = reserved_total - freed_total;
    limit = (int'(watermark) > NUM_CELLS - 8) ? NUM_CELLS - 8 : int'(watermark);
    can_hold = o.cell_valid && (int'(held) + need <= int'(p.cfg.quota_cells)) &&
        (int'(held_total) + need <= limit);

    // arrival time and line policy
    first = st.session_valid ? first_of(p, st.frontier) : p.seq;
    last = first + (p.heartbeat ? 0 : p.count);
    in_gap = 0;
    if (st.session_valid && !p.heartbeat && (last > st.frontier)) begin
      for (int k = 0; k < st.open; k++)
      if ((first < st.gaps[k].stop) && (last > st.gaps[k].start)) in_gap = 1;
    end
    since_a = longint'(p.timestamp - st.last_a_ns);
    fresh   = st.a_seen && (since_a < longint'({32'd0, p.cfg.staleness_ns}));
    if (p.line == LINE_A) begin
      st.last_a_ns = p.timestamp;
      st.a_seen = 1;
      st.a_stale = 0;
    end else if (p.line == LINE_B) begin
      st.last_b_ns = p.timestamp;
      st.b_seen = 1;
      st.a_stale = !fresh;
    end
    line_drop = ((p.line == LINE_SNAPSHOT) && (p.cfg.recovery_mode != RECOVERY_SNAPSHOT)) ||
        ((p.line == LINE_B) && ((p.cfg.arb_mode == ARB_SINGLE_LINE) ||
                                ((p.cfg.arb_mode == ARB_A_PRIMARY) && fresh && !in_gap)));

    start = 0;
    restart = 0;
    sequenced = 0;

    if (line_drop) begin
      d.value.reason = DROP_LINE_POLICY;
      line_drops++;
    end else if (p.line == LINE_SNAPSHOT) begin
      // sequenced below, without sessions
    end else if (!st.session_valid) begin
      start = 1;
    end else if (p.session_id == st.current_id) begin
      sequenced = 1;
    end else if (st.previous_valid && (p.session_id == st.previous_id)) begin
      d.value.reason = DROP_STALE_SESSION;
      stale_drops++;
    end else if (p.cfg.halt_on_session) begin
      d.value.reason = DROP_DISABLED;
      st.halted = 1;
      h.due = due;
      h.value = p.channel;
      exp_halt.push_back(h);
      halts++;
    end else begin
      start   = 1;
      restart = 1;
    end

    closed = restart ? st.open : 0;
    start_queued = start && !(queue_empty && (closed == 0));
    start_direct = 0;
    if (start && start_queued && !o.ctrl_valid) begin
      d.value.reason = DROP_NO_ROOM;
      no_room++;
      start = 0;
      first = p.cfg.join_on_first ? p.seq : first_of(p, {32'd0, p.cfg.first_seq});
    end else if (start) begin
      sequenced = 1;
      start_seq = p.cfg.join_on_first ? p.seq : {32'd0, p.cfg.first_seq};
      while (st.open != 0) begin
        gap_to_marker(p, st, 0, FLAG_SESSION_END);
        markers_made = 1;
      end
      if (start_queued) begin
        add_step(GOP_APPEND, 1, 0, 0, 0, ELEM_CTRL, int'(ELEM_CTRL_BASE) + o.ctrl, range_record(
                 p, ITEM_MARKER, 1, -1, start_seq, start_seq));
        st.appends++;
        tk.ctrl = 1;
      end else begin
        start_direct = 1;
      end
      if (restart) begin
        st.previous_valid = 1;
        st.previous_id = st.current_id;
        restarts++;
      end
      st.snap_active = 0;
      st.session_valid = 1;
      st.current_id = p.session_id;
      st.frontier = start_seq;
      st.high = start_seq;
      first = p.cfg.join_on_first ? p.seq : first_of(p, st.frontier);
      last = first + (p.heartbeat ? 0 : p.count);
    end

    rec_ok = o.rec_valid && (start ? (closed < GAPS_PER_CHANNEL) : (st.open < GAPS_PER_CHANNEL));
    // a queued session start has the first control element and its lost range the second
    ctrl_left = (start && start_queued) ? o.ctrl_second_valid : o.ctrl_valid;
    ctrl_lost = (start && start_queued) ? o.ctrl_second : o.ctrl;
    if (start && start_queued) queue_empty = 0;
    deliver = 0;
    hold = 0;
    gap_found = 0;
    extended = 0;
    kept = 0;
    kept_start = 0;
    kept_end = 0;
    entry = entry_base(p);
    entry.port = p.port;
    entry.tag = p.tag;
    entry.line = p.line;
    entry.session_start = start_direct;
    entry.timestamp = p.timestamp;

    if (sequenced && p.heartbeat) begin
      if (first > st.high) begin
        gap_found = 1;
        if ((first - st.high <= p.cfg.max_gap) && rec_ok) begin
          add_step(GOP_OPEN, 0, 0, o.rec, 0, ELEM_NONE, 0);
          st.gaps[st.open] = '{
              start: st.high,
              stop: first,
              record: o.rec,
              tag: o.rec_tag,
              segment: 0,
              marked: 0,
              lost: 0,
              recovered: 0,
              waiting: 0
          };
          add_update(p, GUPD_OPEN, o.rec, o.rec_tag, 0, st.high, first);
          st.open++;
          tk.rec = 1;
          opens++;
          st.high = first;
        end else if ((first - st.high <= p.cfg.max_gap) && (st.open != 0)) begin
          add_step(GOP_DISCARD, 0, 0, st.gaps[st.open-1].record, 0, ELEM_NONE, 0);
          st.gaps[st.open-1].stop = first;
          st.gaps[st.open-1].segment = 0;
          discard_segment(st.gaps[st.open-1]);
          add_update(p, GUPD_CHANGE, st.gaps[st.open-1].record, st.gaps[st.open-1].tag, 0,
                     st.gaps[st.open-1].start, first);
          merges++;
          st.high = first;
        end else if ((st.open == 0) && queue_empty) begin
          marker_entry(p, st.high, first - st.high, start_direct, due);
          lost_now += first - st.high;
          st.frontier = first;
          st.high = first;
          start_direct = 0;
        end else if (ctrl_left) begin
          add_step(GOP_APPEND, st.open == 0, (st.open == 0) ? 0 : st.gaps[st.open-1].record, 0, 0,
                   ELEM_CTRL, int'(ELEM_CTRL_BASE) + ctrl_lost, range_record(
                   p, ITEM_MARKER, 0, -1, st.high, first));
          tk.ctrl = 1;
          tk.ctrl_second = start && start_queued;
          if (tk.ctrl_second) start_lost++;
          queued_lost++;
          if (st.open == 0) begin
            st.appends++;
            st.frontier = first;
          end else begin
            st.gaps[st.open-1].segment++;
            st.gaps[st.open-1].marked = 1;
            st.gaps[st.open-1].lost += first - st.high;
          end
          st.high = first;
        end else begin
          gap_found = 0;
        end
      end
      if (start_direct) marker_entry(p, st.frontier, 0, 1, due);
    end else if (sequenced) begin
      target = -1;
      if (last > st.frontier) begin
        for (int k = st.open - 1; k >= 0; k--)
        if ((first < st.gaps[k].stop) && (last > st.gaps[k].start)) target = k;
      end
      // a run past H that can be neither delivered nor held is refused as from H on
      runs_on = (target >= 0) && runs_through(st, target, last);
      run_refused = runs_on && (last > st.high) &&
          !can_hold && !((target == 0) && (first <= st.gaps[0].start) && queue_empty);
      if (run_refused) refused_runs++;
      if ((last <= st.frontier) || ((target < 0) && (last <= st.high))) begin
        d.value.reason = DROP_DUPLICATE;
        c.value.duplicate = 1;
        duplicates++;
      end else if (runs_on && !run_refused) begin
        model_gap_t g;
        int far_gap;
        bit far_front;
        bit far_close;
        int low;
        int removed;
        logic [APPEND_W-1:0] far_segment;
        bit far_marked;
        longint unsigned far_lost;
        longint unsigned far_recovered;
        g = st.gaps[target];
        far_gap = target + 1;
        while (runs_through(st, far_gap, last)) far_gap++;
        far_close = (far_gap < st.open) && (last >= st.gaps[far_gap].stop);
        far_front = (far_gap < st.open) && (last > st.gaps[far_gap].start) &&
            (last < st.gaps[far_gap].stop);
        far_segment = far_close ? st.gaps[far_gap].segment : 0;
        far_marked = far_close ? st.gaps[far_gap].marked : 0;
        far_lost = far_close ? st.gaps[far_gap].lost : 0;
        far_recovered = far_close ? st.gaps[far_gap].recovered : 0;
        kept_start = (first <= g.start) ? g.start : first;
        kept_end = far_close ? st.gaps[far_gap].stop : last;
        kept = 1;
        if ((target == 0) && (first <= g.start) && queue_empty) begin
          deliver = 1;
        end else if (can_hold) begin
          hold = 1;
        end else begin
          d.value.reason = DROP_NO_ROOM;
          no_room++;
          kept = 0;
        end
        if (deliver || hold) begin
          runs++;
          for (int k = target; k < far_gap; k++) begin
            if (st.gaps[k].marked) marked_runs++;
            discard_segment(st.gaps[k]);
          end
          for (int k = target + 1; k < far_gap; k++) begin
            add_step(GOP_CLOSE, 0, g.record, st.gaps[k].record, 0, ELEM_NONE, 0);
            add_update(p, GUPD_CLOSE, st.gaps[k].record, st.gaps[k].tag, 0, st.gaps[k].start,
                       st.gaps[k].stop);
            free_record(st.gaps[k].record);
          end
          add_step(GOP_DISCARD, 0, 0, g.record, 0, ELEM_NONE, 0);
          if (far_close) begin
            add_step(GOP_CLOSE, 0, g.record, st.gaps[far_gap].record, 0, ELEM_NONE, 0);
            add_update(p, GUPD_CLOSE, st.gaps[far_gap].record, st.gaps[far_gap].tag, 0,
                       st.gaps[far_gap].start, st.gaps[far_gap].stop);
            free_record(st.gaps[far_gap].record);
          end
          if (first > g.start) begin
            add_step(GOP_PREPEND, 0, 0, g.record, 0, ELEM_HELD, o.first_cell);
            st.gaps[target].stop = first;
            st.gaps[target].segment = 1 + far_segment;
            st.gaps[target].marked = far_marked;
            st.gaps[target].lost = far_lost;
            st.gaps[target].recovered = far_recovered + reply_messages(p, kept_start, kept_end);
            add_update(p, GUPD_CHANGE, g.record, g.tag, 0, g.start, first);
            low = target + 1;
          end else begin
            add_step(GOP_CLOSE, target == 0, (target == 0) ? 0 : st.gaps[target-1].record,
                     g.record, 0, deliver ? ELEM_NONE : ELEM_HELD, deliver ? 0 : o.first_cell);
            add_update(p, GUPD_CLOSE, g.record, g.tag, 0, g.start, g.stop);
            free_record(g.record);
            if (target == 0) begin
              st.appends += far_segment + (deliver ? 0 : 1);
            end else begin
              st.gaps[target-1].segment += 1 + far_segment;
              st.gaps[target-1].marked |= far_marked;
              st.gaps[target-1].lost += far_lost;
              st.gaps[target-1].recovered += far_recovered + reply_messages(p, kept_start, kept_end);
            end
            low = target;
          end
          if (far_front) begin
            st.gaps[far_gap].start = last;
            add_update(p, GUPD_CHANGE, st.gaps[far_gap].record, st.gaps[far_gap].tag, 0, last,
                       st.gaps[far_gap].stop);
          end
          if (far_gap == st.open) st.high = last;
          removed = (far_close ? far_gap + 1 : far_gap) - low;
          for (int k = 0; k < removed; k++) remove_gap(st, low);
        end
      end else if ((target >= 0) && !run_refused) begin
        model_gap_t g;
        bit front;
        bit back;
        g = st.gaps[target];
        front = first <= g.start;
        back = last >= g.stop;
        kept_start = front ? g.start : first;
        kept_end = back ? g.stop : last;
        kept = 1;
        if ((target == 0) && front && queue_empty) begin
          deliver = 1;
          if (back) begin
            add_step(GOP_CLOSE, 1, 0, g.record, 0, ELEM_NONE, 0);
            st.appends += g.segment;
          end
        end else if (!can_hold || (!front && !back && !rec_ok)) begin
          d.value.reason = DROP_NO_ROOM;
          no_room++;
          kept = 0;
        end else begin
          hold = 1;
          if (front && back) begin
            add_step(GOP_CLOSE, target == 0, (target == 0) ? 0 : st.gaps[target-1].record, g.record,
                     0, ELEM_HELD, o.first_cell);
            if (target == 0) st.appends += 1 + g.segment;
            else begin
              st.gaps[target-1].segment += 1 + g.segment;
              st.gaps[target-1].marked |= g.marked;
              st.gaps[target-1].lost += g.lost;
              st.gaps[target-1].recovered += g.recovered + reply_messages(p, kept_start, kept_end);
            end
          end else if (front) begin
            add_step(GOP_APPEND, target == 0, (target == 0) ? 0 : st.gaps[target-1].record, 0, 0,
                     ELEM_HELD, o.first_cell);
            if (target == 0) st.appends++;
            else begin
              st.gaps[target-1].segment++;
              st.gaps[target-1].recovered += reply_messages(p, kept_start, kept_end);
            end
          end else if (back) begin
            add_step(GOP_PREPEND, 0, 0, g.record, 0, ELEM_HELD, o.first_cell);
            st.gaps[target].segment++;
            st.gaps[target].recovered += reply_messages(p, kept_start, kept_end);
          end else begin
            add_step(GOP_SPLIT, 0, 0, g.record, o.rec, ELEM_HELD, o.first_cell);
            tk.rec = 1;
          end
        end
        if (deliver || hold) begin
          fills[{front, back}]++;
          if (front && back) begin
            add_update(p, GUPD_CLOSE, g.record, g.tag, 0, g.start, g.stop);
            remove_gap(st, target);
            free_record(g.record);
          end else if (front) begin
            st.gaps[target].start = last;
            add_update(p, GUPD_CHANGE, g.record, g.tag, 0, last, g.stop);
            if (target == 0) st.frontier = last;
          end else if (back) begin
            st.gaps[target].stop = first;
            add_update(p, GUPD_CHANGE, g.record, g.tag, 0, g.start, first);
          end else begin
            add_update(p, GUPD_CHANGE, g.record, g.tag, 0, g.start, first);
            add_update(p, GUPD_SPLIT, o.rec, o.rec_tag, g.record, last, g.stop);
            for (int k = GAPS_PER_CHANNEL - 1; k > target + 1; k--) st.gaps[k] = st.gaps[k-1];
            st.gaps[target+1] = '{
                start: last,
                stop: g.stop,
                record: o.rec,
                tag: o.rec_tag,
                segment: g.segment,
                marked: g.marked,
                lost: g.lost,
                recovered: g.recovered,
                waiting: g.waiting
            };
            st.gaps[target].stop = first;
            st.gaps[target].segment = 1;
            st.gaps[target].marked = 0;
            st.gaps[target].lost = 0;
            st.gaps[target].recovered = reply_messages(p, kept_start, kept_end);
            st.open++;
          end
        end
      end else if (first <= st.high) begin
        kept_start = st.high;
        kept_end = last;
        kept = 1;
        if ((st.open == 0) && queue_empty) begin
          deliver = 1;
        end else if (can_hold) begin
          hold = 1;
          add_step(GOP_APPEND, st.open == 0, (st.open == 0) ? 0 : st.gaps[st.open-1].record, 0, 0,
                   ELEM_HELD, o.first_cell);
          if (st.open == 0) st.appends++;
          else begin
            st.gaps[st.open-1].segment++;
            st.gaps[st.open-1].recovered += reply_messages(p, kept_start, kept_end);
          end
        end else if ((st.open != 0) && (st.gaps[st.open-1].stop == st.high) &&
                     (st.gaps[st.open-1].segment == 0)) begin
          // a packet that may not be held keeps its range inside a gap (architecture, Errors
          // and limits), here the last gap extended over it
          st.gaps[st.open-1].stop = last;
          add_update(p, GUPD_CHANGE, st.gaps[st.open-1].record, st.gaps[st.open-1].tag, 0,
                     st.gaps[st.open-1].start, last);
          refused_extends++;
          extended = 1;
        end else if (rec_ok) begin
          add_step(GOP_OPEN, 0, 0, o.rec, 0, ELEM_NONE, 0);
          st.gaps[st.open] = '{
              start: st.high,
              stop: last,
              record: o.rec,
              tag: o.rec_tag,
              segment: 0,
              marked: 0,
              lost: 0,
              recovered: 0,
              waiting: 0
          };
          add_update(p, GUPD_OPEN, o.rec, o.rec_tag, 0, st.high, last);
          st.open++;
          tk.rec = 1;
          refused_opens++;
          extended = 1;
        end else if (st.open != 0) begin
          add_step(GOP_DISCARD, 0, 0, st.gaps[st.open-1].record, 0, ELEM_NONE, 0);
          st.gaps[st.open-1].stop = last;
          st.gaps[st.open-1].segment = 0;
          discard_segment(st.gaps[st.open-1]);
          add_update(p, GUPD_CHANGE, st.gaps[st.open-1].record, st.gaps[st.open-1].tag, 0,
                     st.gaps[st.open-1].start, last);
          refused_merges++;
          extended = 1;
        end else if (ctrl_left) begin
          add_step(GOP_APPEND, 1, 0, 0, 0, ELEM_CTRL, int'(ELEM_CTRL_BASE) + ctrl_lost, range_record(
                   p, ITEM_MARKER, 0, -1, st.high, last));
          tk.ctrl = 1;
          tk.ctrl_second = start && start_queued;
          queued_lost++;
          st.appends++;
          extended = 1;
        end
        if (!deliver && !hold) begin
          d.value.reason = DROP_NO_ROOM;
          no_room++;
          kept = 0;
        end
        if (deliver || hold || extended) begin
          st.high = last;
          if (st.open == 0) st.frontier = last;
        end
      end else begin
        bit wide;
        wide = (first - st.high) > p.cfg.max_gap;
        kept_start = first;
        kept_end = last;
        kept = 1;
        gap_found = 1;
        if (!wide && rec_ok) begin
          if (can_hold) begin
            hold = 1;
            add_step(GOP_OPEN, 0, 0, o.rec, 0, ELEM_HELD, o.first_cell);
            st.gaps[st.open] = '{
                start: st.high,
                stop: first,
                record: o.rec,
                tag: o.rec_tag,
                segment: 1,
                marked: 0,
                lost: 0,
                recovered: reply_messages(p, kept_start, kept_end),
                waiting: 0
            };
            add_update(p, GUPD_OPEN, o.rec, o.rec_tag, 0, st.high, first);
            st.open++;
            tk.rec = 1;
            opens++;
          end else begin
            // the dropped packet's range stays inside the new gap
            add_step(GOP_OPEN, 0, 0, o.rec, 0, ELEM_NONE, 0);
            st.gaps[st.open] = '{
                start: st.high,
                stop: last,
                record: o.rec,
                tag: o.rec_tag,
                segment: 0,
                marked: 0,
                lost: 0,
                recovered: 0,
                waiting: 0
            };
            add_update(p, GUPD_OPEN, o.rec, o.rec_tag, 0, st.high, last);
            st.open++;
            tk.rec   = 1;
            extended = 1;
          end
        end else if (!wide && (st.open != 0)) begin
          if (!can_hold) begin
            add_step(GOP_DISCARD, 0, 0, st.gaps[st.open-1].record, 0, ELEM_NONE, 0);
            st.gaps[st.open-1].stop = last;
            st.gaps[st.open-1].segment = 0;
            discard_segment(st.gaps[st.open-1]);
            add_update(p, GUPD_CHANGE, st.gaps[st.open-1].record, st.gaps[st.open-1].tag, 0,
                       st.gaps[st.open-1].start, last);
            extended = 1;
          end else begin
            hold = 1;
            add_step(GOP_DISCARD, 0, 0, st.gaps[st.open-1].record, 0, ELEM_NONE, 0);
            add_step(GOP_APPEND, 0, st.gaps[st.open-1].record, 0, 0, ELEM_HELD, o.first_cell);
            st.gaps[st.open-1].stop = first;
            st.gaps[st.open-1].segment = 1;
            discard_segment(st.gaps[st.open-1]);
            st.gaps[st.open-1].recovered = reply_messages(p, kept_start, kept_end);
            add_update(p, GUPD_CHANGE, st.gaps[st.open-1].record, st.gaps[st.open-1].tag, 0,
                       st.gaps[st.open-1].start, first);
            merges++;
          end
        end else if ((st.open == 0) && queue_empty) begin
          deliver = 1;
          entry.lost_before = first - st.high;
          lost_now += first - st.high;
        end else if (ctrl_left && can_hold) begin
          hold = 1;
          tk.ctrl = 1;
          tk.ctrl_second = start && start_queued;
          if (tk.ctrl_second) start_lost++;
          queued_lost++;
          add_step(GOP_APPEND, st.open == 0, (st.open == 0) ? 0 : st.gaps[st.open-1].record, 0, 0,
                   ELEM_CTRL, int'(ELEM_CTRL_BASE) + ctrl_lost, range_record(
                   p, ITEM_MARKER, 0, -1, st.high, first));
          add_step(GOP_APPEND, st.open == 0, (st.open == 0) ? 0 : st.gaps[st.open-1].record, 0, 0,
                   ELEM_HELD, o.first_cell);
          if (st.open == 0) st.appends += 2;
          else begin
            st.gaps[st.open-1].segment += 2;
            st.gaps[st.open-1].marked = 1;
            st.gaps[st.open-1].lost += first - st.high;
            st.gaps[st.open-1].recovered += reply_messages(p, kept_start, kept_end);
          end
        end
        if (deliver || hold || extended) begin
          if (st.open == 0) st.frontier = last;
          st.high = last;
        end
        if (!deliver && !hold) begin
          d.value.reason = DROP_NO_ROOM;
          no_room++;
          kept = 0;
          gap_found = extended;
        end
      end

      if (deliver) begin
        entry.kind = ITEM_PACKET;
        entry.flags[FLAG_RECOVERED] = (p.line == LINE_RETRANS);
        entry.seq = kept_start;
        entry.count = kept_end - kept_start;
        entry.head_skip = COUNT_W'(kept_start - first);
        entry.payload_len = p.payload_len;
        entry.framing = p.framing;
        expect_dlv(entry, due);
        if (kept_start != first) trims++;
        delivered++;
        d.value.action = ACTION_DELIVER;
      end else if (start_direct) begin
        marker_entry(p, st.frontier, 0, 1, due);
      end
    end else if (!line_drop && (p.line == LINE_SNAPSHOT)) begin
      // snapshot line, delivered at the frontier with C = L + 1 kept for the end flag
      bit waiting_any;
      bit session_ok;
      bit covers;
      int closed_gaps;
      longint unsigned cover_end;
      waiting_any = 0;
      for (int k = 0; k < st.open; k++) if (st.gaps[k].waiting) waiting_any = 1;
      session_ok = st.session_valid && ((p.session_id == st.current_id) || (p.session_id == '0));
      if (p.snap_begin) begin
        cover_end = (p.seq_64 ? p.last_applied : widen(e_read, p.last_applied[31:0])) + 1;
      end else begin
        cover_end = st.snap_cover;
      end
      closed_gaps = 0;
      for (int k = 0; k < st.open; k++) if (st.gaps[k].stop <= cover_end) closed_gaps = k + 1;
      covers = p.snap_end && (cover_end > st.frontier);
      if (!session_ok) begin
        d.value.reason = DROP_STALE_SESSION;
        snap_session++;
      end else if (p.snap_begin && !waiting_any) begin
        d.value.reason = DROP_LINE_POLICY;
        st.snap_active = 0;
        snap_early++;
      end else if (p.snap_begin && (cover_end <= st.frontier)) begin
        d.value.reason = DROP_LINE_POLICY;
        st.snap_active = 0;
        snap_stale++;
      end else if (!p.snap_begin && !st.snap_active) begin
        d.value.reason = DROP_LINE_POLICY;
        snap_inactive++;
      end else if (!p.snap_begin && p.snap_end && cover_stale) begin
        d.value.reason = DROP_NO_ROOM;
        snap_cover_stale++;
      end else if (!p.heartbeat && !queue_empty && !can_hold) begin
        d.value.reason = DROP_NO_ROOM;
        snap_no_room++;
      end else if (covers && (closed_gaps == 0) && !o.ctrl_valid) begin
        d.value.reason = DROP_NO_ROOM;
        snap_no_ctrl++;
      end else begin
        if (p.snap_begin) begin
          st.snap_active = 1;
          st.snap_cover = cover_end;
          hist_cover_set[0] = 1;
        end
        if (!p.heartbeat) begin
          kept = 1;
          kept_start = first;
          kept_end = last;
          if (queue_empty) begin
            deliver = 1;
            entry.kind = ITEM_PACKET;
            entry.flags[FLAG_SNAPSHOT] = 1'b1;
            entry.seq = first;
            entry.count = last - first;
            entry.payload_len = p.payload_len;
            entry.framing = p.framing;
            expect_dlv(entry, due);
            d.value.action = ACTION_DELIVER;
            snap_delivered++;
          end else begin
            hold = 1;
            add_step(GOP_APPEND, 1, 0, 0, 0, ELEM_HELD, o.first_cell);
            st.appends++;
            snap_held++;
          end
        end
        if (p.snap_end) begin
          st.snap_active = 0;
          if (!covers) begin
            snap_unchanged++;
          end else begin
            elem_record_t content;
            content = range_record(p, ITEM_MARKER, 0, FLAG_SNAPSHOT_COVERED, st.frontier, cover_end);
            if (closed_gaps > 0) begin
              add_step(GOP_CLOSE, 1, 0, st.gaps[0].record, 0, ELEM_GAP,
                       int'(ELEM_GAP_BASE) + st.gaps[0].record, content);
              st.appends += 1 + st.gaps[0].segment;
            end else begin
              add_step(GOP_APPEND, 1, 0, 0, 0, ELEM_CTRL, int'(ELEM_CTRL_BASE) + o.ctrl, content);
              st.appends++;
              tk.ctrl = 1;
            end
            for (int k = 1; k < closed_gaps; k++) begin
              add_step(GOP_CLOSE, 1, 0, st.gaps[k].record, 0, ELEM_NONE, 0);
              st.appends += st.gaps[k].segment;
            end
            for (int k = 0; k < closed_gaps; k++) begin
              add_update(p, GUPD_CLOSE, st.gaps[k].record, st.gaps[k].tag, 0, st.gaps[k].start,
                         st.gaps[k].stop);
              free_record(st.gaps[k].record);
            end
            for (int k = 0; k < closed_gaps; k++) remove_gap(st, 0);
            if ((st.open != 0) && (st.gaps[0].start < cover_end)) begin
              st.gaps[0].start = cover_end;
              add_update(p, GUPD_CHANGE, st.gaps[0].record, st.gaps[0].tag, 0, cover_end,
                         st.gaps[0].stop);
              snap_straddle++;
            end
            if (cover_end > st.high) st.high = cover_end;
            st.frontier = (st.open != 0) ? st.gaps[0].start : st.high;
            snap_covered++;
          end
        end
      end
    end

    if (hold) begin
      d.value.action = ACTION_HOLD;
      holds++;
      hold_entry = '0;
      hold_entry.port = p.port;
      hold_entry.tag = p.tag;
      hold_entry.first_cell = o.first_cell;
      hold_entry.cells = PACKET_CELLS_W'(need);
      hold_entry.header.channel = p.channel;
      hold_entry.header.line = p.line;
      hold_entry.header.port = p.port;
      hold_entry.header.flags[FLAG_RECOVERED] = (p.line == LINE_RETRANS);
      hold_entry.header.flags[FLAG_SNAPSHOT] = (p.line == LINE_SNAPSHOT);
      hold_entry.header.seq = kept_start;
      hold_entry.header.head_skip = COUNT_W'(kept_start - first);
      hold_entry.header.count = COUNT_W'(kept_end - kept_start);
      hold_entry.header.timestamp = p.timestamp;
      hold_entry.header.payload_len = p.payload_len;
      hold_entry.header.framing = p.framing;
      cmd_now.cells = CELL_COUNT_W'(need);
      st.reserved += CELL_COUNT_W'(need);
      reserved_total += CELL_COUNT_W'(need);
      tk.first_cell = 1;
      next_cell++;
    end
    if (tk.rec) void'(free_recs.pop_front());
    if (tk.ctrl) next_ctrl++;
    if (tk.ctrl_second) next_ctrl++;

    c.value.gap  = gap_found;
    c.value.lost = lost_now;
    c.value.recovered = RECOVERED_CHANGE_W'(-recovered_gone);
    if (kept && (deliver || hold))
      c.value.recovered += RECOVERED_CHANGE_W'(reply_messages(p, kept_start, kept_end));
    recovered_sum[p.channel] += longint'(c.value.recovered);

    // skew against the other line
    if (p.line == LINE_A) begin
      if (st.b_seen && (st.last_b_seq == first)) begin
        st.skew_ns = st.last_b_ns[31:0] - st.last_a_ns[31:0];
        skews++;
      end
      st.last_a_seq = first;
    end else if (p.line == LINE_B) begin
      if (st.a_seen && (st.last_a_seq == first)) begin
        st.skew_ns = st.last_b_ns[31:0] - st.last_a_ns[31:0];
        skews++;
      end
      st.last_b_seq = first;
    end

    take_at[due-DECISION_LAG] = tk;
    finish_slot(p, due, st.current_id, hold, hold_entry);
    make_visible(p.channel, due, appends_before, st.appends, hold ? need : 0);
    exp_dec.push_back(d);
    exp_cnt.push_back(c);
    lost_sum[p.channel] += c.value.lost;
    model[p.channel] = st;
  endfunction

  // output checks, each stream in order and at exactly the fixed latency
  always @(posedge clk) begin
    if (rst_n) begin
      if ($test$plusargs("trace") && dec_valid) $display("dec at cycle %0d t=%0t", cycle, $time);
      if ($test$plusargs("trace"))
        $display(
            "  c%0d in %b s1 %b s2 %b s3 %b s4 %b out %b",
            cycle,
            pkt_valid,
            dut.s1_valid,
            dut.s2_valid,
            dut.s3_valid,
            dut.u_write.dec_valid_r,
            dec_valid
        );
      if (dec_valid) begin
        if (exp_dec.size() == 0) $fatal(1, "unexpected decision %p", dec);
        if (exp_dec[0].due != cycle)
          $fatal(1, "decision at cycle %0d, expected at %0d", cycle, exp_dec[0].due);
        if (dec !== exp_dec[0].value)
          $fatal(
              1,
              "decision mismatch at cycle %0d: got %s %s, expected %s %s, channel %0d line %0d seq %h count %0d heartbeat %0d wide %0d frontier %h",
              cycle,
              dec.action.name(),
              dec.reason.name(),
              exp_dec[0].value.action.name(),
              exp_dec[0].value.reason.name(),
              exp_dec[0].pkt.channel,
              exp_dec[0].pkt.line,
              exp_dec[0].pkt.seq,
              exp_dec[0].pkt.count,
              exp_dec[0].pkt.heartbeat,
              exp_dec[0].pkt.seq_64,
              exp_dec[0].frontier
          );
        void'(exp_dec.pop_front());
        checked_dec++;
      end else if ((exp_dec.size() != 0) && (exp_dec[0].due <= cycle)) begin
        $fatal(1, "missing decision due at cycle %0d", exp_dec[0].due);
      end

      if (dlv_valid) begin
        if (exp_dlv.size() == 0) $fatal(1, "unexpected entry %p", dlv);
        if (exp_dlv[0].due != cycle)
          $fatal(1, "entry at cycle %0d, expected at %0d: %p", cycle, exp_dlv[0].due, dlv);
        if (dlv !== exp_dlv[0].value)
          $fatal(1, "entry mismatch at cycle %0d\n got %p\n exp %p", cycle, dlv, exp_dlv[0].value);
        void'(exp_dlv.pop_front());
        checked_dlv++;
      end else if ((exp_dlv.size() != 0) && (exp_dlv[0].due <= cycle)) begin
        $fatal(1, "missing entry due at cycle %0d: %p", exp_dlv[0].due, exp_dlv[0].value);
      end

      if (cnt_valid) begin
        if (exp_cnt.size() == 0) $fatal(1, "unexpected counter event %p", cnt);
        if ((exp_cnt[0].due != cycle) || (cnt !== exp_cnt[0].value))
          $fatal(
              1,
              "counter mismatch at cycle %0d\n got %p\n exp %p (due %0d)",
              cycle,
              cnt,
              exp_cnt[0].value,
              exp_cnt[0].due
          );
        void'(exp_cnt.pop_front());
      end else if ((exp_cnt.size() != 0) && (exp_cnt[0].due <= cycle)) begin
        $fatal(1, "missing counter event due at cycle %0d", exp_cnt[0].due);
      end

      if (status_valid) begin
        if (exp_status.size() == 0) $fatal(1, "unexpected status %p", status);
        if ((exp_status[0].due != cycle) || (status !== exp_status[0].value))
          $fatal(
              1,
              "status mismatch at cycle %0d\n got %p\n exp %p",
              cycle,
              status,
              exp_status[0].value
          );
        void'(exp_status.pop_front());
      end else if ((exp_status.size() != 0) && (exp_status[0].due <= cycle)) begin
        $fatal(1, "missing status due at cycle %0d", exp_status[0].due);
      end

      if (halt_valid) begin
        if (exp_halt.size() == 0) $fatal(1, "unexpected halt of channel %0d", halt_channel);
        if ((exp_halt[0].due != cycle) || (halt_channel !== exp_halt[0].value))
          $fatal(1, "halt mismatch at cycle %0d", cycle);
        void'(exp_halt.pop_front());
      end else if ((exp_halt.size() != 0) && (exp_halt[0].due <= cycle)) begin
        $fatal(1, "missing halt due at cycle %0d", exp_halt[0].due);
      end

      if (gap_cmd_valid) begin
        if (exp_cmd.size() == 0) $fatal(1, "unexpected list command %p", gap_cmd);
        if ((exp_cmd[0].due != cycle) || (gap_cmd !== exp_cmd[0].value))
          $fatal(
              1,
              "list command mismatch at cycle %0d\n got %p\n exp %p (due %0d)",
              cycle,
              gap_cmd,
              exp_cmd[0].value,
              exp_cmd[0].due
          );
        void'(exp_cmd.pop_front());
      end else if ((exp_cmd.size() != 0) && (exp_cmd[0].due <= cycle)) begin
        $fatal(1, "missing list command due at cycle %0d: %p", exp_cmd[0].due, exp_cmd[0].value);
      end

      if (hold_valid) begin
        if (exp_hold.size() == 0) $fatal(1, "unexpected hold entry %p", hold_out);
        if ((exp_hold[0].due != cycle) || (hold_out !== exp_hold[0].value))
          $fatal(
              1,
              "hold entry mismatch at cycle %0d\n got %p\n exp %p",
              cycle,
              hold_out,
              exp_hold[0].value
          );
        void'(exp_hold.pop_front());
      end else if ((exp_hold.size() != 0) && (exp_hold[0].due <= cycle)) begin
        $fatal(1, "missing hold entry due at cycle %0d", exp_hold[0].due);
      end

      if (gap_upd_valid != '0) begin
        if (exp_upd.size() == 0) $fatal(1, "unexpected gap update %p", gap_upd);
        if ((exp_upd[0].due != cycle) || (gap_upd_valid !== exp_upd[0].valid))
          $fatal(
              1,
              "gap update mask %b at cycle %0d, expected %b due %0d",
              gap_upd_valid,
              cycle,
              exp_upd[0].valid,
              exp_upd[0].due
          );
        for (int index = 0; index < GAP_UPDATES; index++) begin
          if (gap_upd_valid[index] && (gap_upd[index] !== exp_upd[0].value[index]))
            $fatal(
                1,
                "gap update %0d mismatch at cycle %0d\n got %p\n exp %p",
                index,
                cycle,
                gap_upd[index],
                exp_upd[0].value[index]
            );
        end
        void'(exp_upd.pop_front());
      end else if ((exp_upd.size() != 0) && (exp_upd[0].due <= cycle)) begin
        $fatal(1, "missing gap update due at cycle %0d", exp_upd[0].due);
      end

      // offers taken in the decision cycle
      begin
        take_t expected;
        expected = take_at.exists(cycle) ? take_at[cycle] : '{default: 0};
        if ((cell_take !== expected.first_cell) || (rec_take !== expected.rec) ||
            (ctrl_take !== expected.ctrl) || (ctrl_second_take !== expected.ctrl_second)) begin
          foreach (exp_dec[index])
          if (exp_dec[index].due == cycle + DECISION_LAG)
            $display(
                "decided channel %0d line %0d seq %h count %0d as %s %s, frontier %h",
                exp_dec[index].pkt.channel,
                exp_dec[index].pkt.line,
                exp_dec[index].pkt.seq,
                exp_dec[index].pkt.count,
                exp_dec[index].value.action.name(),
                exp_dec[index].value.reason.name(),
                exp_dec[index].frontier
            );
          $fatal(1, "takes cell %b record %b control %b %b at cycle %0d, expected %b %b %b %b",
                 cell_take, rec_take, ctrl_take, ctrl_second_take, cycle, expected.first_cell,
                 expected.rec, expected.ctrl, expected.ctrl_second);
        end
        if (take_at.exists(cycle)) take_at.delete(cycle);
      end
    end
  end

  // dfh_gap: counts read like a ram, pops and frees trail what the commands made visible, and
  // each pop is reported in the next cycle
  always @(posedge clk) begin
    pop_data <= pops[gap_rd_channel];
    pop_valid <= 1'b0;
    if (pop_at.exists(cycle)) begin
      pops[pop_at[cycle]] <= pops[pop_at[cycle]] + 1'b1;
      pop_valid <= 1'b1;
      pop_channel <= CHANNEL_W'(pop_at[cycle]);
      pop_at.delete(cycle);
    end
    freed_data <= freed[gap_rd_channel];
    freed_total_data <= freed_total;
    while ((pending.size() != 0) && (pending[0].due <= cycle)) begin
      visible_appends[pending[0].channel] += APPEND_W'(pending[0].appends);
      visible_reserved[pending[0].channel] += CELL_COUNT_W'(pending[0].cells);
      void'(pending.pop_front());
    end
    if ((busy.size() != 0) && ($urandom_range(0, 99) < pop_pct)) begin
      int channel;
      int cells;
      channel = busy[$urandom_range(0, busy.size()-1)];
      cells = $urandom_range(1, 4);
      if (cells > int'(CELL_COUNT_W'(visible_reserved[channel] - freed[channel])))
        cells = int'(CELL_COUNT_W'(visible_reserved[channel] - freed[channel]));
      freed[channel] <= freed[channel] + CELL_COUNT_W'(cells);
      freed_total <= freed_total + CELL_COUNT_W'(cells);
    end
  end

  // last entry per channel, for the directed checks
  dlv_entry_t last_entry[NUM_CHANNELS];
  always @(posedge clk) begin
    if (rst_n && dlv_valid) last_entry[dlv.channel] <= dlv;
  end

  // stimulus
  longint unsigned now_ns;
  logic [TAG_W-1:0] next_tag;
  int fixed_len;
  bit gap_mode;
  int slot;

  always @(posedge clk) now_ns <= now_ns + 3;

  function automatic seq_pkt_t make_pkt(int channel, line_e line, longint unsigned seq, int count,
                                        bit heartbeat, logic [SESSION_ID_W-1:0] session_id,
                                        longint unsigned timestamp);
    seq_pkt_t p;
    p = '0;
    p.kind = EVENT_NONE;
    p.hit = 1'b1;
    p.port = PORT_W'($urandom_range(0, NUM_PORTS - 1));
    p.tag = next_tag;
    next_tag++;
    p.channel = CHANNEL_W'(channel);
    p.line = line;
    p.seq_64 = (line == LINE_RETRANS) ? seq64_reply[channel] : seq64[channel];
    p.seq = p.seq_64 ? seq : {32'd0, seq[31:0]};
    p.count = COUNT_W'(count);
    p.heartbeat = heartbeat;
    p.session_id = session_id;
    p.timestamp = timestamp;
    p.payload_len = (fixed_len != 0) ? LEN_W'(fixed_len) : LEN_W'($urandom_range(18, 1400));
    p.framing.per_message = per_message[channel];
    p.framing.first_msg_offset = 8'd20;
    p.cfg = cfg[channel];
    return p;
  endfunction

  function automatic seq_pkt_t make_event(event_kind_e kind, int channel);
    seq_pkt_t p;
    p = '0;
    p.kind = kind;
    p.hit = 1'b1;
    p.channel = CHANNEL_W'(channel);
    p.cfg = cfg[channel];
    return p;
  endfunction

  // Each pop is chosen three cycles before it is made, so that a packet's model step knows
  // the pops that are reported to it in stages 1 to 3.
  function automatic void plan_pop(longint at);
    int channel;
    if ((busy.size() == 0) || ($urandom_range(0, 99) >= pop_pct)) return;
    channel = busy[$urandom_range(0, busy.size()-1)];
    if (planned_pops[channel] == visible_appends[channel]) return;
    planned_pops[channel] += 1'b1;
    pop_at[at] = channel;
  endfunction

  // the count read in stage 0 plus the pops reported in the three cycles after it
  function automatic logic [APPEND_W-1:0] seen_pops(int channel, longint read_cycle);
    logic [APPEND_W-1:0] count;
    count = pops[channel];
    for (longint at = read_cycle; at < read_cycle + 3; at++) begin
      if (pop_at.exists(at) && (pop_at[at] == channel)) count += 1'b1;
    end
    return count;
  endfunction

  // one driver takes queued slots in order; packets skip the free eighth cycle
  seq_pkt_t stim_q[$];

  longint first_drive_cycle;
  longint ready_cycle;

  always @(negedge clk) begin
    offer_t now_offer;
    if (rst_n && init_done && (ready_cycle < 0)) ready_cycle = cycle;
    offer_at[cycle+3] = make_offer();
    plan_pop(cycle + 3);
    now_offer = offer_at.exists(cycle) ? offer_at[cycle] : '{default: 0};
    if (offer_at.exists(cycle)) offer_at.delete(cycle);
    cell_valid = now_offer.cell_valid;
    cell_offer = now_offer.first_cell;
    rec_valid = now_offer.rec_valid;
    rec = now_offer.rec;
    rec_tag = now_offer.rec_tag;
    ctrl_valid = now_offer.ctrl_valid;
    ctrl = now_offer.ctrl;
    ctrl_second_valid = now_offer.ctrl_second_valid;
    ctrl_second = now_offer.ctrl_second;
    pkt_valid = 1'b0;
    pkt = '0;
    if (rst_n && init_done && (stim_q.size() != 0) &&
        ((stim_q[0].kind != EVENT_NONE) || ((cycle % 8) != 7))) begin
      pkt_valid = 1'b1;
      pkt = stim_q.pop_front();
      if (first_drive_cycle < 0) first_drive_cycle = cycle;
      model_step(pkt, cycle + LATENCY);
      if ($test$plusargs("trace"))
        $display(
            "drive cycle %0d kind %0d ch %0d line %0d seq %h count %0d hb %0d sid %h",
            cycle,
            pkt.kind,
            pkt.channel,
            pkt.line,
            pkt.seq,
            pkt.count,
            pkt.heartbeat,
            pkt.session_id[15:0]
        );
    end
  end

  function automatic void drive(seq_pkt_t p);
    stim_q.push_back(p);
  endfunction

  task automatic wait_idle();
    while (stim_q.size() != 0) @(negedge clk);
  endtask

  // the following packets go out on consecutive cycles
  task automatic align();
    wait_idle();
    while ((cycle % 8) != 0) @(negedge clk);
  endtask

  task automatic idle(int cycles);
    wait_idle();
    repeat (cycles) @(negedge clk);
  endtask

  function automatic void send(int channel, line_e line, longint unsigned seq, int count = 1,
                               logic [SESSION_ID_W-1:0] session_id = 1,
                               longint unsigned lag_ns = 0);
    drive(make_pkt(channel, line, seq, count, 0, session_id, now_ns + lag_ns));
  endfunction

  function automatic void heartbeat(int channel, line_e line, longint unsigned next,
                                    logic [SESSION_ID_W-1:0] session_id = 1);
    drive(make_pkt(channel, line, next, 0, 1, session_id, now_ns));
  endfunction

  function automatic void snap(int channel, longint unsigned seq, int count, bit begin_flag,
                               bit end_flag, longint unsigned last_applied,
                               logic [SESSION_ID_W-1:0] session_id = 0, bit empty = 0);
    seq_pkt_t p;
    p = make_pkt(channel, LINE_SNAPSHOT, seq, empty ? 0 : count, empty, session_id, now_ns);
    p.snap_begin = begin_flag;
    p.snap_end = end_flag;
    p.last_applied = p.seq_64 ? last_applied : {32'd0, last_applied[31:0]};
    drive(p);
  endfunction

  task automatic drain();
    idle(LATENCY + 2);
    if (exp_dec.size() || exp_dlv.size() || exp_cnt.size() || exp_status.size() || exp_halt.size() ||
        exp_cmd.size() || exp_hold.size() || exp_upd.size())
      $fatal(1, "expectations left after drain");
  endtask

  function automatic void set_channel(int channel, bit wide, bit messages, arb_mode_e arb,
                                      logic [31:0] first_seq, bit join_first = 0, bit halt = 0,
                                      logic [31:0] staleness = 0);
    chan_cfg_t c;
    c = '0;
    c.enable = 1'b1;
    c.arb_mode = arb;
    c.recovery_mode = RECOVERY_MARK_LOST;
    c.halt_on_session = halt;
    c.join_on_first = join_first;
    c.class_id = CLASS_W'(channel % NUM_CLASSES);
    c.dest_stream = 1'b1;
    c.dest_ring = channel[0];
    c.ring = RING_W'(channel);
    c.staleness_ns = staleness;
    c.max_gap = 32'hFFFF_FFFF;
    c.quota_cells = 14'h3FFF;
    c.first_seq = first_seq;
    cfg[channel] = c;
    seq64[channel] = wide;
    seq64_reply[channel] = wide;
    per_message[channel] = messages;
  endfunction

  task automatic expect_entry(int channel, item_kind_e kind, longint unsigned seq,
                              longint unsigned count, longint unsigned lost, bit start);
    dlv_entry_t entry;
    idle(LATENCY + 1);
    entry = last_entry[channel];
    if ((entry.kind != kind) || (entry.seq != seq) || (entry.count != count) ||
        (entry.lost_before != lost) || (entry.session_start != start))
      $fatal(
          1,
          "channel %0d entry %p, expected kind %s seq %0d count %0d lost %0d start %0d",
          channel,
          entry,
          kind.name(),
          seq,
          count,
          lost,
          start
      );
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    stim_q.delete();
    repeat (cycles) @(negedge clk);
    exp_dec.delete();
    exp_dlv.delete();
    exp_cnt.delete();
    exp_status.delete();
    exp_halt.delete();
    exp_cmd.delete();
    exp_hold.delete();
    exp_upd.delete();
    take_at.delete();
    pending.delete();
    pop_at.delete();
    busy.delete();
    free_recs.delete();
    for (int record = 0; record < NUM_GAP_RECORDS; record++) free_recs.push_back(record);
    reserved_total = '0;
    freed_total = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      model[channel] = '{default: '0};
      pops[channel] = '0;
      planned_pops[channel] = '0;
      visible_appends[channel] = '0;
      freed[channel] = '0;
      visible_reserved[channel] = '0;
      busy_flag[channel] = 0;
    end
    for (int index = 0; index < 2; index++) begin
      hist_due[index] = -10;
      hist_begin[index] = 0;
      hist_cover_set[index] = 0;
    end
    rst_n <= 1'b1;
    first_drive_cycle = -1;
    ready_cycle = -1;
    set_channel(7, 0, 1, ARB_FIRST_ARRIVAL, 9);
    send(7, LINE_A, 9, 2);
    send(7, LINE_B, 9, 2);
    @(negedge clk);
    if (init_done) $fatal(1, "initialization done right after reset");
    while (!init_done) begin
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "initialization never completes");
      @(negedge clk);
    end
  endtask

  // directed cases

  task automatic test_decisions();
    seq_pkt_t p;
    set_channel(1, 0, 1, ARB_FIRST_ARRIVAL, 100);
    send(1, LINE_A, 100, 3);
    expect_entry(1, ITEM_PACKET, 100, 3, 0, 1);
    send(1, LINE_A, 103, 2);
    send(1, LINE_A, 110, 4);
    expect_entry(1, ITEM_PACKET, 110, 4, 5, 0);
    send(1, LINE_B, 100, 3);
    send(1, LINE_B, 112, 5);
    expect_entry(1, ITEM_PACKET, 114, 3, 0, 0);
    if (last_entry[1].head_skip != 2) $fatal(1, "head trim not applied");
    heartbeat(1, LINE_A, 120);
    expect_entry(1, ITEM_MARKER, 117, 3, 0, 0);
    heartbeat(1, LINE_B, 118);
    send(1, LINE_A, 119, 1);
    send(1, LINE_A, 120, 1);
    p = make_pkt(1, LINE_A, 121, 1, 0, 1, now_ns);
    p.hit = 0;
    drive(p);
    p = make_pkt(1, LINE_A, 121, 1, 0, 1, now_ns);
    p.malformed = 1;
    drive(p);
    p = make_pkt(1, LINE_A, 121, 1, 0, 1, now_ns);
    p.cfg.enable = 0;
    drive(p);
    p = make_pkt(1, LINE_SNAPSHOT, 121, 1, 0, 1, now_ns);
    drive(p);
    p = make_pkt(1, LINE_RETRANS, 120, 3, 0, 1, now_ns);
    drive(p);
    expect_entry(1, ITEM_PACKET, 121, 2, 0, 0);
    if (!last_entry[1].flags[FLAG_RECOVERED]) $fatal(1, "retransmission without recovered flag");
    drain();

    // per-packet numbering and a heartbeat that establishes the session
    set_channel(2, 0, 0, ARB_FIRST_ARRIVAL, 7);
    heartbeat(2, LINE_A, 5);
    expect_entry(2, ITEM_MARKER, 7, 0, 0, 1);
    heartbeat(2, LINE_A, 9);
    send(2, LINE_B, 9);
    send(2, LINE_A, 9);
    send(2, LINE_A, 12);
    drain();

    // a first packet that is a duplicate of the new session
    set_channel(3, 0, 1, ARB_FIRST_ARRIVAL, 50);
    send(3, LINE_A, 40, 5);
    expect_entry(3, ITEM_MARKER, 50, 0, 0, 1);
    send(3, LINE_A, 45, 10);
    send(3, LINE_A, 45, 10);
    drain();

    // join on first
    set_channel(4, 1, 1, ARB_FIRST_ARRIVAL, 0, 1);
    send(4, LINE_B, 64'h0000_0123_0000_0010, 4);
    expect_entry(4, ITEM_PACKET, 64'h0000_0123_0000_0010, 4, 0, 1);
    send(4, LINE_A, 64'h0000_0123_0000_0010, 4);
    drain();
  endtask

  // a and b copies on consecutive cycles, in every order, at full rate
  task automatic test_copies();
    set_channel(10, 0, 1, ARB_FIRST_ARRIVAL, 1);
    set_channel(11, 0, 0, ARB_FIRST_ARRIVAL, 1);
    set_channel(12, 1, 1, ARB_FIRST_ARRIVAL, 1);
    for (int round = 0; round < 40; round++) begin
      longint unsigned base;
      base = 1 + round * 4;
      if (round % 2 == 0) align();
      send(10, LINE_A, base, 2);
      send(10, LINE_B, base, 2);
      send(10, LINE_B, base + 2, 2);
      send(10, LINE_A, base + 2, 2);
      send(11, LINE_A, base);
      send(12, LINE_A, base, 4);
      send(11, LINE_B, base);
      send(12, LINE_B, base + 1, 2);
      send(11, LINE_B, base + 1);
      send(11, LINE_A, base + 1);
      send(11, LINE_A, base + 2);
      send(11, LINE_A, base + 3);
      send(11, LINE_B, base + 2);
      send(11, LINE_B, base + 3);
      send(12, LINE_B, base + 2, 3);
    end
    drain();
  endtask

  task automatic test_wrap();
    longint unsigned s;
    set_channel(20, 0, 1, ARB_FIRST_ARRIVAL, 32'hFFFF_FFF0);
    s = 64'hFFFF_FFF0;
    for (int step = 0; step < 30; step++) begin
      send(20, LINE_A, s, 3);
      send(20, LINE_B, s, 3);
      if (step % 5 == 4) send(20, LINE_B, s + 1, 4);
      s = s + 3;
      if (step % 7 == 3) s = s + 2;
    end
    heartbeat(20, LINE_A, s + 5);
    send(20, LINE_A, s + 4, 3);
    send(20, LINE_B, s + 6, 1);
    drain();
    if (model[20].frontier < TWO_32) $fatal(1, "wrap case did not cross 2^32");

    // 64-bit sequences, with jumps wider than a word
    set_channel(21, 1, 1, ARB_FIRST_ARRIVAL, 0, 1);
    s = 64'h0000_00F0_FFFF_FFF0;
    for (int step = 0; step < 20; step++) begin
      send(21, LINE_A, s, 2);
      send(21, LINE_B, s, 2);
      s = s + 2;
      if (step == 10) s = s + 64'h0000_0003_0000_0000;
    end
    send(21, LINE_B, s - 64'h0000_0003_0000_0000, 2);
    drain();

    // no negative value exists below a small frontier, so the far value is taken
    set_channel(22, 0, 1, ARB_FIRST_ARRIVAL, 5);
    send(22, LINE_A, 5, 1);
    send(22, LINE_A, 32'hFFFF_FFF0, 2);
    expect_entry(22, ITEM_PACKET, 64'hFFFF_FFF0, 2, 64'hFFFF_FFEA, 0);
    send(22, LINE_B, 32'hFFFF_FFF0, 2);
    send(22, LINE_A, 3, 1);
    expect_entry(22, ITEM_PACKET, 64'h1_0000_0003, 1, 64'h11, 0);
    drain();

    // a distance of exactly 2^31 goes to the larger value
    set_channel(23, 0, 0, ARB_FIRST_ARRIVAL, 32'h10);
    send(23, LINE_A, 32'h10);
    send(23, LINE_A, 32'h8000_0011);
    expect_entry(23, ITEM_PACKET, 64'h8000_0011, 1, 64'h8000_0000, 0);
    send(23, LINE_A, 32'h12);
    send(23, LINE_B, 32'h12);
    expect_entry(23, ITEM_PACKET, 64'h1_0000_0012, 1, 64'h8000_0000, 0);
    heartbeat(23, LINE_A, 32'h8000_0013);
    expect_entry(23, ITEM_MARKER, 64'h1_0000_0013, 64'h8000_0000, 0, 0);
    drain();
  endtask

  // replies in the other sequence width, right behind a live packet
  task automatic test_widths();
    set_channel(24, 0, 1, ARB_FIRST_ARRIVAL, 100);
    seq64_reply[24] = 1;
    send(24, LINE_A, 100, 2);
    align();
    send(24, LINE_A, 102, 3);
    send(24, LINE_RETRANS, 64'h1_0000_0107, 1);
    send(24, LINE_A, 32'h0000_0108, 2);
    send(24, LINE_RETRANS, 64'h0000_0000_0000_0120, 1);
    send(24, LINE_RETRANS, 64'h1_0000_010A, 3);
    send(24, LINE_B, 32'h0000_010C, 2);
    expect_entry(24, ITEM_PACKET, 64'h1_0000_010D, 1, 0, 0);
    align();
    send(24, LINE_A, 32'h0000_0110, 1);
    send(24, LINE_RETRANS, 64'h1_0000_0111, 1);
    expect_entry(24, ITEM_PACKET, 64'h1_0000_0111, 1, 0, 0);
    drain();

    set_channel(25, 1, 1, ARB_FIRST_ARRIVAL, 0, 1);
    seq64_reply[25] = 0;
    send(25, LINE_A, 64'h5_FFFF_FFF0, 4);
    align();
    send(25, LINE_RETRANS, 32'hFFFF_FFF4, 20);
    send(25, LINE_A, 64'h6_0000_0008, 2);
    send(25, LINE_B, 64'h6_0000_0004, 2);
    send(25, LINE_RETRANS, 32'h0000_000A, 2);
    send(25, LINE_A, 64'h5_0000_000C, 2);
    send(25, LINE_B, 64'h7_0000_000C, 2);
    expect_entry(25, ITEM_PACKET, 64'h7_0000_000C, 2, 64'h1_0000_0000, 0);
    align();
    send(25, LINE_RETRANS, 32'h0000_0010, 1);
    send(25, LINE_A, 64'h6_0000_0011, 1);
    send(25, LINE_RETRANS, 32'h0000_0012, 1);
    send(25, LINE_A, 64'h7_0000_0013, 1);
    drain();
  endtask

  task automatic test_sessions();
    longint unsigned t0;
    // b lags 20 us and keeps sending old-session copies
    set_channel(30, 0, 1, ARB_FIRST_ARRIVAL, 1);
    for (int s = 1; s < 40; s += 2) begin
      send(30, LINE_A, s, 2, 'hA1);
      send(30, LINE_B, s, 2, 'hA1, 20_000);
    end
    // new session, its first packets lost on a
    send(30, LINE_A, 5, 2, 'hB2);
    expect_entry(30, ITEM_PACKET, 5, 2, 4, 1);
    for (int s = 7; s < 30; s += 2) begin
      send(30, LINE_A, s, 2, 'hB2);
      send(30, LINE_B, s + 33, 2, 'hA1, 20_000);
    end
    if (model[30].current_id != 'hB2) $fatal(1, "stale copies restarted the channel");
    drain();

    // review case: e at 3,000,000,000 restarts at first_seq 1
    set_channel(31, 0, 1, ARB_FIRST_ARRIVAL, 32'd3_000_000_000);
    send(31, LINE_A, 32'd3_000_000_000, 2, 'h11);
    send(31, LINE_A, 32'd3_000_000_002, 2, 'h11);
    cfg[31].first_seq = 1;
    align();
    send(31, LINE_A, 1, 1, 'h22);
    send(31, LINE_B, 1, 1, 'h22);
    send(31, LINE_A, 2, 2, 'h22);
    send(31, LINE_B, 32'd3_000_000_004, 2, 'h11);
    expect_entry(31, ITEM_PACKET, 2, 2, 0, 0);
    drain();
    if (model[31].frontier != 4) $fatal(1, "review case frontier %0d", model[31].frontier);
    set_channel(32, 0, 1, ARB_FIRST_ARRIVAL, 32'd3_000_000_000);
    send(32, LINE_A, 32'd3_000_000_000, 2, 'h11);
    cfg[32].first_seq = 1;
    send(32, LINE_A, 1, 1, 'h22);
    expect_entry(32, ITEM_PACKET, 1, 1, 0, 1);
    drain();

    // halt policy
    set_channel(33, 0, 0, ARB_FIRST_ARRIVAL, 10, 0, 1);
    send(33, LINE_A, 10, 1, 'h5);
    send(33, LINE_A, 11, 1, 'h5);
    send(33, LINE_A, 12, 1, 'h6);
    send(33, LINE_A, 13, 1, 'h5);
    send(33, LINE_B, 12, 1, 'h6);
    drive(make_event(EVENT_STATUS_READ, 33));
    drive(make_event(EVENT_CHANNEL_RESET, 33));
    send(33, LINE_A, 20, 1, 'h6);
    send(33, LINE_A, 10, 1, 'h6);
    drive(make_event(EVENT_STATUS_READ, 33));
    drain();
    if (halts == 0) $fatal(1, "halt policy never halted");

    // a-primary failover
    set_channel(34, 0, 0, ARB_A_PRIMARY, 1, 0, 0, 1000);
    t0 = now_ns;
    send(34, LINE_A, 1);
    send(34, LINE_B, 1);
    send(34, LINE_B, 2);
    idle(200);
    send(34, LINE_B, 2);
    send(34, LINE_B, 3);
    send(34, LINE_A, 3);
    send(34, LINE_B, 4);
    send(34, LINE_A, 4);
    idle(400);
    send(34, LINE_B, 5);
    send(34, LINE_A, 6);
    drive(make_event(EVENT_STATUS_READ, 34));
    drain();

    // single line
    set_channel(35, 0, 0, ARB_SINGLE_LINE, 1);
    send(35, LINE_B, 1);
    send(35, LINE_A, 1);
    send(35, LINE_B, 2);
    drain();

    // staleness when the times differ in their high words, either way round
    set_channel(36, 0, 0, ARB_A_PRIMARY, 1, 0, 0, 1000);
    send(36, LINE_A, 1);
    send(36, LINE_B, 2, 1, 1, 64'h1_0000_000A);
    send(36, LINE_B, 3, 1, 1, 64'h0_FFFF_FFFF);
    send(36, LINE_A, 3, 1, 1, 64'h2_0000_0000);
    send(36, LINE_B, 4);
    send(36, LINE_B, 5, 1, 1, 64'h1_FFFF_FF00);
    send(36, LINE_B, 6, 1, 1, 64'h2_0000_03E8);
    drive(make_event(EVENT_STATUS_READ, 36));
    drain();
  endtask

  task automatic test_events();
    set_channel(40, 0, 1, ARB_FIRST_ARRIVAL, 1);
    send(40, LINE_A, 1, 2);
    drive(make_event(EVENT_STATUS_READ, 40));
    send(40, LINE_B, 1, 2);
    drive(make_event(EVENT_QUIESCE, 40));
    send(40, LINE_A, 3, 2);
    drive(make_event(EVENT_CHANNEL_RESET, 40));
    send(40, LINE_B, 3, 2);
    send(40, LINE_A, 5, 2);
    drive(make_event(EVENT_STATUS_READ, 40));
    drive(make_event(EVENT_CHANNEL_RESET, 40));
    drive(make_event(EVENT_STATUS_READ, 40));
    cfg[40].enable = 0;
    send(40, LINE_A, 7, 2);
    drive(make_event(EVENT_QUIESCE, 40));
    drive(make_event(EVENT_STATUS_READ, 40));
    cfg[40].enable = 1;
    send(40, LINE_A, 7, 2);
    drain();
  endtask

  // random traffic against the model
  localparam int NUM_ACTIVE = 12;
  int active[NUM_ACTIVE];
  longint unsigned feed[NUM_ACTIVE];
  logic [SESSION_ID_W-1:0] feed_session[NUM_ACTIVE];
  logic [SESSION_ID_W-1:0] old_session[NUM_ACTIVE];

  function automatic longint unsigned behind(longint unsigned s, int distance);
    return (s > distance) ? s - distance : s;
  endfunction

  function automatic void random_channel(int index);
    int channel;
    bit wide;
    logic [31:0] first;
    channel = active[index];
    wide = $urandom_range(0, 3) == 0;
    case ($urandom_range(
        0, 3
    ))
      0: first = 32'hFFFF_FF00 + $urandom_range(0, 200);
      1: first = $urandom_range(0, 1000);
      2: first = 32'h7FFF_FF00 + $urandom_range(0, 512);
      default: first = $urandom();
    endcase
    set_channel(channel, wide, $urandom_range(0, 1), arb_mode_e'($urandom_range(0, 2)), first,
                $urandom_range(0, 3) == 0, $urandom_range(0, 4) == 0, $urandom_range(0, 3) * 400);
    if ($urandom_range(0, 3) == 0) seq64_reply[channel] = !wide;
    if (wide && ($urandom_range(0, 1) == 0)) begin
      cfg[channel].join_on_first = 1;
      feed[index] = {32'($urandom_range(0, 4)), first};
    end else begin
      feed[index] = first;
    end
    feed_session[index] = {$urandom(), $urandom()};
    old_session[index]  = feed_session[index] + 1;
    if (gap_mode) begin
      cfg[channel].max_gap = $urandom_range(4, 3000);
      cfg[channel].quota_cells = $urandom_range(2, 300);
      cfg[channel].recovery_mode = recovery_mode_e'($urandom_range(0, 2));
    end
  endfunction

  // snapshot waits, and snapshot packets around the frontier with the session ID, none, or
  // a wrong one
  function automatic void random_snapshot(int channel, int index, int count);
    logic [SESSION_ID_W-1:0] id;
    if ((model[channel].open != 0) && ($urandom_range(0, 3) == 0)) begin
      timer(channel, $urandom_range(0, model[channel].open - 1), 0, EXPIRE_SNAPSHOT_WAIT);
      return;
    end
    case ($urandom_range(
        0, 7
    ))
      0: id = feed_session[index] + 1;
      1, 2, 3: id = feed_session[index];
      default: id = '0;
    endcase
    snap(channel, $urandom_range(0, 100), count, $urandom_range(0, 2) == 0, $urandom_range(0, 2
         ) == 0, behind(model[channel].frontier, $urandom_range(0, 4)) + $urandom_range(0, 60), id,
         $urandom_range(0, 9) == 0);
  endfunction

  task automatic random_run(int slots, longint stop_cycle = -1);
    wait_idle();
    for (int index = 0; index < NUM_ACTIVE; index++) begin
      active[index] = 100 + index * 37;
      random_channel(index);
    end
    for (int n = 0; n < slots; n++) begin
      int index;
      int channel;
      int count;
      int pick;
      longint unsigned s;
      seq_pkt_t p;
      while (stim_q.size() > 2) @(negedge clk);
      if ((stop_cycle >= 0) && (cycle >= stop_cycle)) break;
      index = $urandom_range(0, NUM_ACTIVE - 1);
      channel = active[index];
      count = per_message[channel] ? $urandom_range(1, 6) : 1;
      pick = $urandom_range(0, 99);
      if (gap_mode && (model[channel].open != 0) && ($urandom_range(0, 2) == 0)) begin
        model_gap_t g;
        line_e line;
        g = model[channel].gaps[$urandom_range(0, model[channel].open-1)];
        s = g.start + $urandom_range(0, 3) - 1;
        if ((g.stop - g.start) > 2) s = g.start + $urandom_range(0, int'(g.stop - g.start) - 1);
        line = line_e'($urandom_range(0, 2));
        send(channel, line, s, count, feed_session[index]);
        if ($urandom_range(0, 1) == 0)
          send(channel, (line == LINE_A) ? LINE_B : LINE_A, s, count, feed_session[index]);
        continue;
      end
      if (gap_mode && (cfg[channel].recovery_mode == RECOVERY_SNAPSHOT) && ($urandom_range(
              0, 7
          ) == 0)) begin
        random_snapshot(channel, index, count);
        continue;
      end
      if (pick < 40) begin
        s = feed[index];
        send(channel, LINE_A, s, count, feed_session[index], $urandom_range(0, 50));
        if ($urandom_range(0, 2) != 0)
          send(channel, LINE_B, s, count, feed_session[index], $urandom_range(0, 3000));
        feed[index] = s + count;
      end else if (pick < 55) begin
        s = behind(feed[index], $urandom_range(0, 8));
        send(channel, line_e'($urandom_range(0, 2)), s, count, feed_session[index], $urandom_range(
             0, 3000));
      end else if (pick < 65) begin
        feed[index] = feed[index] + $urandom_range(1, 20);
        s = feed[index];
        send(channel, line_e'($urandom_range(0, 1)), s, count, feed_session[index]);
        feed[index] = s + count;
      end else if (pick < 70) begin
        heartbeat(channel, line_e'($urandom_range(0, 1)), behind(
                  feed[index] + $urandom_range(0, 3), 1), feed_session[index]);
      end else if (pick < 73) begin
        send(channel, LINE_B, behind(feed[index], $urandom_range(0, 10)), count, old_session[index],
             20_000);
      end else if (pick < 75) begin
        old_session[index] = feed_session[index];
        feed_session[index] = feed_session[index] + 2;
        feed[index] = cfg[channel].join_on_first ? feed[index] :
            {32'd0, cfg[channel].first_seq} + $urandom_range(0, 3);
        send(channel, LINE_A, feed[index], count, feed_session[index]);
        feed[index] = feed[index] + count;
      end else if (pick < 78) begin
        drive(make_event(EVENT_STATUS_READ, channel));
      end else if (pick < 79) begin
        drive(make_event(EVENT_QUIESCE, channel));
      end else if (pick < 80) begin
        drive(make_event(EVENT_CHANNEL_RESET, channel));
      end else if (pick < 81) begin
        drive(make_event(EVENT_CHANNEL_RESET, channel));
        wait_idle();
        random_channel(index);
      end else if (pick < 82) begin
        cfg[channel].enable = !cfg[channel].enable;
      end else if (pick < 84) begin
        p = make_pkt(channel, LINE_A, feed[index], count, 0, feed_session[index], now_ns);
        p.hit = $urandom_range(0, 1);
        p.malformed = !p.hit ? 1'b0 : 1'b1;
        drive(p);
      end else if (pick < 86) begin
        send(channel, LINE_SNAPSHOT, feed[index], count, feed_session[index]);
      end else if (pick < 90) begin
        send(channel, LINE_RETRANS, behind(feed[index], $urandom_range(0, 4)), count,
             feed_session[index]);
      end else if (gap_mode && (pick < 95)) begin
        if (model[channel].open != 0)
          timer(channel, $urandom_range(0, model[channel].open - 1), $urandom_range(0, 3) == 0,
                expire_reason_e'($urandom_range(0, 3)));
        else idle(1);
      end else begin
        idle($urandom_range(0, 3));
      end
    end
  endtask

  // gap path

  function automatic void set_offers(int cells, int records, int controls);
    cell_pct = cells;
    rec_pct  = records;
    ctrl_pct = controls;
  endfunction

  function automatic void set_gap_channel(int channel, bit wide, logic [31:0] first_seq,
                                          logic [31:0] max_gap, logic [13:0] quota = 14'h3FFF);
    set_channel(channel, wide, 1, ARB_FIRST_ARRIVAL, first_seq);
    cfg[channel].max_gap = max_gap;
    cfg[channel].quota_cells = quota;
  endfunction

  function automatic void timer(int channel, int gap, bit stale,
                                expire_reason_e why = EXPIRE_BOUND);
    seq_pkt_t   p;
    model_gap_t g;
    p = make_event(EVENT_TIMER, channel);
    g = model[channel].gaps[gap];
    p.gap_record = GAP_REC_W'(g.record);
    p.event_arg = '0;
    p.event_arg[TAG_W-1:0] = TAG_W'(g.tag) + TAG_W'(stale);
    p.event_arg[9:8] = why;
    drive(p);
  endfunction

  // the model against hand-worked values, and the design against the model through a status read
  task automatic check_state(int channel, longint unsigned frontier, longint unsigned high,
                             int open);
    wait_idle();
    if ((model[channel].frontier != frontier) || (model[channel].high != high) ||
        (model[channel].open != open))
      $fatal(
          1,
          "channel %0d at E %h H %h with %0d gaps, expected E %h H %h with %0d",
          channel,
          model[channel].frontier,
          model[channel].high,
          model[channel].open,
          frontier,
          high,
          open
      );
    drive(make_event(EVENT_STATUS_READ, channel));
  endtask

  task automatic test_gap_rows();
    longint fills_before[4];
    set_offers(100, 100, 100);
    pop_pct   = 0;
    fixed_len = 100;
    set_gap_channel(60, 0, 100, 1000);
    send(60, LINE_A, 100, 2);
    send(60, LINE_A, 110, 2);
    check_state(60, 102, 112, 1);
    send(60, LINE_A, 112, 3);
    fills_before = fills;
    send(60, LINE_B, 105, 2);
    check_state(60, 102, 115, 2);
    send(60, LINE_A, 104, 1);
    send(60, LINE_A, 108, 2);
    send(60, LINE_RETRANS, 107, 1);
    check_state(60, 102, 115, 1);
    heartbeat(60, LINE_A, 130);
    check_state(60, 102, 130, 2);
    send(60, LINE_A, 102, 1);
    send(60, LINE_B, 100, 4);
    check_state(60, 115, 130, 1);
    send(60, LINE_A, 115, 3);
    send(60, LINE_A, 125, 5);
    check_state(60, 118, 130, 1);
    if ((fills[0] == fills_before[0]) || (fills[1] == fills_before[1]) || (fills[2] == fills_before[2]) ||
        (fills[3] == fills_before[3]))
      $fatal(1, "a fill case was not reached");

    // no record offered, then a fifth gap, each merged into the last gap
    set_offers(100, 0, 100);
    send(60, LINE_A, 140, 2);
    check_state(60, 118, 142, 1);
    set_offers(100, 100, 100);
    send(60, LINE_A, 150, 2);
    send(60, LINE_A, 160, 2);
    send(60, LINE_A, 170, 2);
    check_state(60, 118, 172, 4);
    send(60, LINE_A, 180, 2);
    check_state(60, 118, 182, 4);
    heartbeat(60, LINE_B, 190);
    check_state(60, 118, 190, 4);

    // too wide behind open gaps, the marker follows the last segment
    send(60, LINE_A, 5000, 1);
    check_state(60, 118, 5001, 4);
    set_offers(100, 100, 0);
    send(60, LINE_A, 7000, 1);
    heartbeat(60, LINE_A, 9000);
    check_state(60, 118, 5001, 4);
    set_offers(100, 100, 100);

    // expiries: a stale tag, then markers in place
    timer(60, 1, 1);
    timer(60, 1, 0, EXPIRE_LINE_WAIT);
    check_state(60, 118, 5001, 3);
    timer(60, 0, 0, EXPIRE_RETRY_LIMIT);
    check_state(60, 152, 5001, 2);
    timer(60, 1, 0, EXPIRE_SNAPSHOT_WAIT);
    drive(make_event(EVENT_QUIESCE, 60));
    check_state(60, 5001, 5001, 0);
    pop_pct = 50;
    drain();
  endtask

  // One held packet is released by a fill, and the next packet follows at a growing distance and
  // phase until the pop of that packet is reported in the next one's decision.
  task automatic test_gap_last_pop();
    longint empties_before;
    set_offers(100, 100, 100);
    fixed_len = 100;
    empties_before = last_pop_empties;
    for (int index = 0; (index < 192) && (last_pop_empties == empties_before); index++) begin
      int channel;
      channel = 200 + index;
      pop_pct = 0;
      set_gap_channel(channel, 0, 100, 1000);
      send(channel, LINE_A, 100, 1);
      send(channel, LINE_A, 102, 1);
      align();
      idle(index / 24);
      pop_pct = 100;
      send(channel, LINE_A, 101, 1);
      idle(index % 24);
      send(channel, LINE_A, 103, 1);
      check_state(channel, 104, 104, 0);
      idle(LATENCY);
    end
    if (last_pop_empties == empties_before) $fatal(1, "no pop was reported in a decision cycle");
    pop_pct   = 50;
    fixed_len = 0;
    drain();
  endtask

  // two gaps [110,112) and [114,116) with [112,114) and [116,118) held, H 118
  task automatic two_gaps(int channel);
    set_gap_channel(channel, 0, 100, 1000);
    send(channel, LINE_A, 100, 10);
    send(channel, LINE_A, 112, 2);
    send(channel, LINE_A, 116, 2);
    check_state(channel, 110, 118, 2);
  endtask

  // packets that run through a gap into the held data, gaps and free range behind it
  task automatic test_gap_runs();
    longint runs_before;
    longint unsigned lost_before;
    set_offers(100, 100, 100);
    pop_pct    = 0;
    fixed_len  = 100;
    runs_before = runs;

    // a fill that runs on above H
    set_gap_channel(80, 0, 100, 1000);
    send(80, LINE_A, 100, 10);
    heartbeat(80, LINE_A, 111);
    check_state(80, 110, 111, 1);
    send(80, LINE_A, 110, 3);
    check_state(80, 113, 113, 0);
    send(80, LINE_A, 113, 1);
    check_state(80, 114, 114, 0);

    // both gaps and the held data between them
    two_gaps(81);
    send(81, LINE_B, 110, 8);
    check_state(81, 118, 118, 0);

    // the first gap's upper edge and the next gap's lower edge
    two_gaps(82);
    send(82, LINE_B, 111, 4);
    check_state(82, 110, 118, 2);
    send(82, LINE_A, 110, 1);
    check_state(82, 115, 118, 1);
    send(82, LINE_A, 115, 1);
    check_state(82, 118, 118, 0);

    // a fill of the later gap that runs above H
    two_gaps(83);
    send(83, LINE_B, 114, 6);
    check_state(83, 110, 120, 1);
    send(83, LINE_A, 110, 2);
    check_state(83, 120, 120, 0);

    // a b copy over a gap, held data and above H
    set_gap_channel(84, 0, 100, 1000);
    send(84, LINE_A, 100, 10);
    send(84, LINE_A, 112, 2);
    send(84, LINE_B, 110, 6);
    check_state(84, 116, 116, 0);

    // the far gap closes and its part-covered segment stays behind the packet
    two_gaps(85);
    send(85, LINE_A, 120, 2);
    send(85, LINE_B, 111, 6);
    check_state(85, 110, 122, 2);
    send(85, LINE_A, 110, 1);
    check_state(85, 118, 122, 1);

    // a run over the marker of an expired gap takes it out of LOST again
    two_gaps(86);
    timer(86, 1, 0, EXPIRE_BOUND);
    check_state(86, 110, 118, 1);
    lost_before = lost_sum[86];
    send(86, LINE_B, 110, 8);
    check_state(86, 118, 118, 0);
    if (lost_sum[86] != lost_before - 2)
      $fatal(1, "LOST moved by %0d in the run over a marker, expected -2",
             lost_sum[86] - lost_before);

    // four gaps in one packet
    set_gap_channel(87, 0, 100, 1000);
    send(87, LINE_A, 100, 10);
    for (int index = 0; index < 4; index++) send(87, LINE_A, 111 + 2 * index, 1);
    check_state(87, 110, 118, 4);
    send(87, LINE_B, 110, 8);
    check_state(87, 118, 118, 0);

    // held behind the gap before the target, the far gap trimmed
    two_gaps(88);
    send(88, LINE_A, 120, 2);
    send(88, LINE_B, 114, 5);
    check_state(88, 110, 122, 2);
    send(88, LINE_A, 110, 2);
    send(88, LINE_A, 119, 1);
    check_state(88, 122, 122, 0);

    // a held packet ahead in the release queue, the packet is held at its tail
    two_gaps(89);
    send(89, LINE_A, 110, 1);
    send(89, LINE_B, 111, 7);
    check_state(89, 118, 118, 0);

    if (runs - runs_before != 10) $fatal(1, "%0d runs, expected 10", runs - runs_before);
    pop_pct   = 50;
    fixed_len = 0;
    drain();
  endtask

  task automatic expect_counts(int channel, longint unsigned lost, longint unsigned recovered,
                               string what);
    idle(LATENCY + 1);
    if ((lost_sum[channel] != lost) || (recovered_sum[channel] != recovered))
      $fatal(1, "%s: LOST %0d RECOVERED %0d, expected %0d and %0d", what, lost_sum[channel],
             recovered_sum[channel], lost, recovered);
  endtask

  // two gaps [100,102) and [104,106) with [102,104) and [106,108) held at a quota of two, H 108
  task automatic held_at_quota(int channel);
    set_gap_channel(channel, 0, 90, 1000, 2);
    send(channel, LINE_A, 90, 10);
    send(channel, LINE_A, 102, 2);
    send(channel, LINE_A, 106, 2);
    check_state(channel, 100, 108, 2);
  endtask

  // the refusal counts before a case, and the path that its refusal took
  longint refusals_before[3];

  function automatic void mark_refusals();
    refusals_before = '{refused_extends, refused_opens, refused_merges};
  endfunction

  function automatic void expect_refusals(int extended, int opened, int merged, string what);
    longint taken[3];
    taken = '{refused_extends - refusals_before[0], refused_opens - refusals_before[1],
              refused_merges - refusals_before[2]};
    if ((taken[0] != extended) || (taken[1] != opened) || (taken[2] != merged))
      $fatal(1, "%s: refusals extended %0d opened %0d merged %0d, expected %0d %0d %0d", what,
             taken[0], taken[1], taken[2], extended, opened, merged);
  endfunction

  // at the quota, over the second gap and its held segment, a third gap opens over [108,110)
  task automatic refused_third_gap(int channel);
    longint unsigned lost;
    longint unsigned recovered;
    held_at_quota(channel);
    lost = lost_sum[channel];
    recovered = recovered_sum[channel];
    mark_refusals();
    send(channel, LINE_B, 104, 6);
    check_state(channel, 100, 110, 3);
    expect_refusals(0, 1, 0, "third gap");
    send(channel, LINE_A, 100, 2);
    check_state(channel, 104, 110, 2);
    timer(channel, 0, 0, EXPIRE_LINE_WAIT);
    check_state(channel, 108, 110, 1);
    timer(channel, 0, 0, EXPIRE_LINE_WAIT);
    check_state(channel, 110, 110, 0);
    expect_counts(channel, lost + 4, recovered, "both gaps lost");
  endtask

  // no cell, the last gap ends at H with nothing held behind it and is extended
  task automatic refused_extend(int channel);
    set_gap_channel(channel, 0, 100, 1000);
    send(channel, LINE_A, 100, 10);
    send(channel, LINE_A, 112, 2);
    heartbeat(channel, LINE_A, 118);
    check_state(channel, 110, 118, 2);
    mark_refusals();
    set_offers(0, 100, 100);
    send(channel, LINE_B, 116, 4);
    check_state(channel, 110, 120, 2);
    set_offers(100, 100, 100);
    expect_refusals(1, 0, 0, "last gap extended");
    send(channel, LINE_A, 110, 2);
    send(channel, LINE_A, 114, 6);
    check_state(channel, 120, 120, 0);
  endtask

  // no cell and four gaps open, the last gap takes [H, e) and its held segment is discarded
  task automatic refused_four_gaps(int channel);
    set_gap_channel(channel, 0, 100, 1000);
    send(channel, LINE_A, 100, 10);
    for (int index = 0; index < 4; index++) send(channel, LINE_A, 111 + 2 * index, 1);
    check_state(channel, 110, 118, 4);
    mark_refusals();
    set_offers(0, 100, 100);
    send(channel, LINE_B, 116, 4);
    check_state(channel, 110, 120, 4);
    set_offers(100, 100, 100);
    expect_refusals(0, 0, 1, "merge at four gaps");
    for (int index = 0; index < 3; index++) send(channel, LINE_A, 110 + 2 * index, 1);
    check_state(channel, 116, 120, 1);
    send(channel, LINE_A, 116, 4);
    check_state(channel, 120, 120, 0);
  endtask

  // at the quota with no record free, the same merge
  task automatic refused_no_record(int channel);
    longint unsigned lost;
    longint unsigned recovered;
    held_at_quota(channel);
    lost = lost_sum[channel];
    recovered = recovered_sum[channel];
    mark_refusals();
    set_offers(100, 0, 100);
    send(channel, LINE_B, 104, 6);
    check_state(channel, 100, 110, 2);
    set_offers(100, 100, 100);
    expect_refusals(0, 0, 1, "merge without a record");
    send(channel, LINE_A, 100, 2);
    check_state(channel, 104, 110, 1);
    timer(channel, 0, 0, EXPIRE_LINE_WAIT);
    check_state(channel, 110, 110, 0);
    expect_counts(channel, lost + 6, recovered, "merged gap lost");
  endtask

  // a refused run that ends at H changes nothing
  task automatic refused_up_to_high(int channel);
    held_at_quota(channel);
    mark_refusals();
    send(channel, LINE_B, 104, 4);
    check_state(channel, 100, 108, 2);
    expect_refusals(0, 0, 0, "run up to H");
    send(channel, LINE_A, 100, 2);
    check_state(channel, 104, 108, 1);
    timer(channel, 0, 0, EXPIRE_LINE_WAIT);
    check_state(channel, 108, 108, 0);
  endtask

  // no cell, from inside the first gap through both segments, max_gap not applied to [118,121)
  task automatic refused_two_segments(int channel);
    set_gap_channel(channel, 0, 100, 2);
    send(channel, LINE_A, 100, 10);
    send(channel, LINE_A, 112, 2);
    send(channel, LINE_A, 116, 2);
    check_state(channel, 110, 118, 2);
    mark_refusals();
    set_offers(0, 100, 100);
    send(channel, LINE_B, 111, 10);
    check_state(channel, 110, 121, 3);
    set_offers(100, 100, 100);
    expect_refusals(0, 1, 0, "through two segments");
    send(channel, LINE_A, 110, 2);
    send(channel, LINE_A, 114, 2);
    check_state(channel, 118, 121, 1);
    send(channel, LINE_A, 118, 3);
    check_state(channel, 121, 121, 0);
  endtask

  // runs through a gap and held data that are refused for room, past H and up to it
  task automatic test_gap_refused_runs();
    longint runs_before;
    longint refused_before;
    set_offers(100, 100, 100);
    pop_pct = 0;
    fixed_len = 100;
    runs_before = runs;
    refused_before = refused_runs;
    refused_third_gap(100);
    refused_extend(101);
    refused_four_gaps(102);
    refused_no_record(103);
    refused_up_to_high(104);
    refused_two_segments(105);
    if (refused_runs - refused_before != 5)
      $fatal(1, "%0d refused runs past H, expected 5", refused_runs - refused_before);
    if (runs != runs_before) $fatal(1, "%0d runs taken, expected none", runs - runs_before);
    pop_pct   = 50;
    fixed_len = 0;
    drain();
  endtask

  // runs and merges that discard held segments with lost ranges, markers and reply packets
  task automatic test_gap_discards();
    longint runs_before;
    longint marked_before;
    set_offers(100, 100, 100);
    pop_pct = 0;
    fixed_len = 100;
    runs_before = runs;
    marked_before = marked_runs;

    // a wide range queued behind held data, and a B packet through it into the next gap
    set_gap_channel(92, 0, 90, 3);
    send(92, LINE_A, 90, 10);
    send(92, LINE_A, 102, 2);
    send(92, LINE_A, 110, 2);
    send(92, LINE_A, 114, 2);
    check_state(92, 100, 116, 2);
    expect_counts(92, 6, 0, "lost range behind the first gap");
    send(92, LINE_B, 100, 14);
    check_state(92, 116, 116, 0);
    expect_counts(92, 0, 0, "run through the lost range");

    // three gaps with a lost range in every segment, run up past H
    set_gap_channel(93, 0, 100, 3);
    send(93, LINE_A, 100, 10);
    for (int index = 0; index < 3; index++) begin
      send(93, LINE_A, 112 + 11 * index, 1);
      send(93, LINE_A, 120 + 11 * index, 1);
    end
    check_state(93, 110, 143, 3);
    expect_counts(93, 21, 0, "three lost ranges");
    send(93, LINE_B, 110, 40);
    check_state(93, 150, 150, 0);
    expect_counts(93, 0, 0, "run through three segments");

    // a segment merged by a reply that filled its gap, then a held run through it
    set_gap_channel(94, 0, 100, 3);
    send(94, LINE_A, 100, 10);
    send(94, LINE_A, 112, 1);
    send(94, LINE_A, 115, 1);
    send(94, LINE_A, 118, 1);
    send(94, LINE_A, 126, 1);
    send(94, LINE_A, 129, 1);
    check_state(94, 110, 130, 4);
    send(94, LINE_RETRANS, 116, 2);
    check_state(94, 110, 130, 3);
    expect_counts(94, 7, 2, "merged segment");
    send(94, LINE_B, 113, 14);
    check_state(94, 110, 130, 2);
    expect_counts(94, 0, 0, "run through the merged segment");
    send(94, LINE_A, 110, 2);
    check_state(94, 127, 130, 1);
    send(94, LINE_A, 127, 2);
    check_state(94, 130, 130, 0);

    // a reply held in the upper part of a gap and discarded by the fill that runs through it
    set_gap_channel(95, 0, 90, 1000);
    send(95, LINE_A, 90, 10);
    send(95, LINE_A, 104, 2);
    send(95, LINE_RETRANS, 102, 2);
    check_state(95, 100, 106, 1);
    expect_counts(95, 0, 2, "reply held");
    send(95, LINE_B, 100, 6);
    check_state(95, 106, 106, 0);
    expect_counts(95, 0, 0, "reply discarded by a run");

    // per-packet numbering, a reply behind the fourth gap discarded by a fifth gap's merge
    set_channel(96, 0, 0, ARB_FIRST_ARRIVAL, 100);
    send(96, LINE_A, 100);
    for (int index = 0; index < 4; index++) send(96, LINE_A, 102 + 2 * index);
    send(96, LINE_RETRANS, 109);
    check_state(96, 101, 110, 4);
    expect_counts(96, 0, 1, "reply behind the fourth gap");
    send(96, LINE_A, 112);
    check_state(96, 101, 113, 4);
    expect_counts(96, 0, 0, "reply discarded by a merge");
    for (int index = 0; index < 3; index++) send(96, LINE_B, 101 + 2 * index);
    for (int index = 0; index < 5; index++) send(96, LINE_B, 107 + index);
    check_state(96, 113, 113, 0);
    expect_counts(96, 0, 0, "every message in");

    // a reply that a run leaves behind the far gap keeps its count
    set_gap_channel(97, 0, 100, 1000);
    send(97, LINE_A, 100, 10);
    send(97, LINE_A, 112, 2);
    send(97, LINE_RETRANS, 116, 2);
    send(97, LINE_A, 120, 2);
    check_state(97, 110, 122, 3);
    send(97, LINE_B, 110, 7);
    check_state(97, 118, 122, 1);
    expect_counts(97, 0, 2, "reply behind the far gap");

    if (runs - runs_before != 5) $fatal(1, "%0d runs, expected 5", runs - runs_before);
    if (marked_runs - marked_before != 5)
      $fatal(1, "%0d marked segments discarded by runs, expected 5", marked_runs - marked_before);
    pop_pct   = 50;
    fixed_len = 0;
    drain();
  endtask

  task automatic test_gap_limits();
    // quota reached: the frontier packet still closes the first gap directly
    set_offers(100, 100, 100);
    pop_pct   = 0;
    fixed_len = 200;
    set_gap_channel(63, 0, 100, 1000, 4);
    send(63, LINE_A, 100, 1);
    for (int index = 0; index < 6; index++) send(63, LINE_A, 102 + index, 1);
    check_state(63, 101, 108, 2);
    heartbeat(63, LINE_B, 120);
    check_state(63, 101, 120, 3);
    send(63, LINE_RETRANS, 101, 1);
    check_state(63, 106, 120, 2);
    if (model[63].appends != 4) $fatal(1, "segment of the closed gap not spliced");

    // the global watermark, changed only with the pipeline empty
    idle(LATENCY);
    watermark = 14'(reserved_total - freed_total + 3);
    idle(2);
    set_gap_channel(67, 1, 0, 1000);
    cfg[67].join_on_first = 1;
    send(67, LINE_A, 64'h7_0000_0000, 1);
    for (int index = 0; index < 4; index++) send(67, LINE_A, 64'h7_0000_0005 + index, 1);
    // A packet that may not be held keeps its range inside a gap (architecture, Errors and
    // limits). Sequence 8 opens a gap of its own behind the held segment, and 9 extends it.
    check_state(67, 64'h7_0000_0001, 64'h7_0000_0009, 2);
    send(67, LINE_A, 64'h7_0000_0009, 1);
    check_state(67, 64'h7_0000_0001, 64'h7_0000_000A, 2);
    idle(LATENCY);
    watermark = 14'd7936;
    idle(2);

    // no control element with the release queue busy
    set_gap_channel(68, 0, 10, 100);
    send(68, LINE_A, 10, 1);
    send(68, LINE_A, 12, 1);
    send(68, LINE_A, 11, 1);
    check_state(68, 13, 13, 0);
    set_offers(100, 0, 0);
    send(68, LINE_A, 20, 1);
    heartbeat(68, LINE_A, 30);
    check_state(68, 13, 13, 0);
    set_offers(100, 0, 100);
    send(68, LINE_A, 20, 1);
    heartbeat(68, LINE_A, 30);
    check_state(68, 30, 30, 0);
    set_offers(100, 100, 100);
    pop_pct   = 50;
    fixed_len = 0;
    drain();
  endtask

  task automatic test_gap_sessions();
    longint full_before;
    longint unsigned lost_before;
    set_offers(100, 100, 100);
    pop_pct = 0;
    // restart in the middle of gaps
    set_gap_channel(61, 0, 1000, 500);
    send(61, LINE_A, 1000, 1, 'h71);
    send(61, LINE_A, 1005, 1, 'h71);
    send(61, LINE_A, 1010, 1, 'h71);
    check_state(61, 1001, 1011, 2);
    send(61, LINE_A, 1003, 1, 'h72);
    check_state(61, 1000, 1004, 1);
    send(61, LINE_B, 1007, 1, 'h71);
    send(61, LINE_B, 1001, 2, 'h72);
    check_state(61, 1000, 1004, 1);

    // a restart that finds no control element changes nothing
    set_gap_channel(69, 0, 50, 500);
    send(69, LINE_A, 50, 1, 'h1);
    send(69, LINE_A, 55, 1, 'h1);
    set_offers(100, 100, 0);
    send(69, LINE_A, 50, 1, 'h2);
    check_state(69, 51, 56, 1);
    set_offers(100, 100, 100);
    align();
    send(69, LINE_A, 50, 1, 'h2);
    send(69, LINE_B, 52, 1, 'h2);
    send(69, LINE_A, 51, 1, 'h2);
    check_state(69, 53, 53, 0);

    // four gaps closed by a change that also queues its start, a lost range and the packet
    set_gap_channel(90, 0, 500, 300);
    for (int index = 0; index < 5; index++) send(90, LINE_A, 500 + 2 * index, 1, 'h1);
    check_state(90, 501, 509, 4);
    full_before = full_commands;
    send(90, LINE_A, 1500, 1, 'h2);
    check_state(90, 1501, 1501, 0);
    if (full_commands != full_before + 1) $fatal(1, "the change did not take every step");
    send(90, LINE_A, 1501, 1, 'h2);
    check_state(90, 1502, 1502, 0);

    // a merge discards a queued lost range, which leaves LOST again once all arrives
    set_gap_channel(91, 0, 100, 5);
    lost_before = lost_sum[91];
    for (int index = 0; index < 5; index++) send(91, LINE_A, 100 + 3 * index, 1);
    send(91, LINE_A, 200, 1);
    check_state(91, 101, 201, 4);
    if (lost_sum[91] - lost_before != 87)
      $fatal(1, "LOST %0d behind the fourth gap, expected 87", lost_sum[91] - lost_before);
    send(91, LINE_A, 203, 1);
    check_state(91, 101, 204, 4);
    if (lost_sum[91] != lost_before)
      $fatal(1, "LOST %0d after the merge, expected 0", lost_sum[91] - lost_before);
    for (int index = 0; index < 3; index++) send(91, LINE_B, 101 + 3 * index, 2);
    send(91, LINE_B, 110, 93);
    check_state(91, 204, 204, 0);
    if (lost_sum[91] != lost_before)
      $fatal(1, "LOST %0d with every message in, expected 0", lost_sum[91] - lost_before);

    // halt policy with gaps open
    set_gap_channel(62, 0, 10, 500);
    cfg[62].halt_on_session = 1;
    send(62, LINE_A, 10, 1, 'h5);
    send(62, LINE_A, 15, 1, 'h5);
    send(62, LINE_A, 12, 1, 'h6);
    send(62, LINE_A, 11, 1, 'h5);
    check_state(62, 11, 16, 1);
    if (!model[62].halted) $fatal(1, "halt policy with gaps open never halted");
    drive(make_event(EVENT_CHANNEL_RESET, 62));
    send(62, LINE_A, 12, 1, 'h6);
    check_state(62, 10, 13, 1);
    pop_pct = 50;
    drain();
  endtask

  // back-to-back packets of one channel across every fill case, both widths and the wrap
  task automatic test_gap_forwarding();
    logic [APPEND_W-1:0] appends_before;
    set_offers(100, 100, 100);
    pop_pct = 30;
    set_gap_channel(65, 0, 32'hFFFF_FFF0, 5000);
    send(65, LINE_A, 32'hFFFF_FFF0, 2);
    send(65, LINE_A, 32'h0000_0008, 2);
    check_state(65, 64'hFFFF_FFF2, 64'h1_0000_000A, 1);
    align();
    send(65, LINE_A, 32'hFFFF_FFF8, 3);
    send(65, LINE_B, 32'hFFFF_FFF8, 3);
    send(65, LINE_A, 32'h0000_0004, 2);
    send(65, LINE_B, 32'hFFFF_FFFE, 2);
    send(65, LINE_A, 32'h0000_0006, 2);
    send(65, LINE_B, 32'h0000_0001, 3);
    send(65, LINE_A, 32'hFFFF_FFF2, 6);
    check_state(65, 64'hFFFF_FFFB, 64'h1_0000_000A, 2);
    align();
    send(65, LINE_A, 32'h0000_0000, 1);
    send(65, LINE_B, 32'h0000_0000, 1);
    send(65, LINE_A, 32'h0000_0014, 1);
    send(65, LINE_B, 32'h0000_0012, 3);
    heartbeat(65, LINE_A, 32'h0000_0020);
    send(65, LINE_B, 32'h0000_001C, 4);
    check_state(65, 64'hFFFF_FFFB, 64'h1_0000_0020, 3);

    // live 4-byte and reply 8-byte sequences filling one gap on consecutive cycles
    set_gap_channel(66, 0, 32'hFFFF_FF00, 5000);
    seq64_reply[66] = 1;
    send(66, LINE_A, 32'hFFFF_FF00, 1);
    send(66, LINE_A, 32'h0000_0100, 1);
    align();
    send(66, LINE_A, 32'hFFFF_FF01, 16);
    send(66, LINE_RETRANS, 64'h0000_0000_FFFF_FF11, 16);
    send(66, LINE_A, 32'hFFFF_FF40, 4);
    send(66, LINE_RETRANS, 64'h0000_0001_0000_0010, 8);
    send(66, LINE_RETRANS, 64'h0000_0000_FFFF_FF21, 31);
    send(66, LINE_A, 32'hFFFF_FF44, 60);
    check_state(66, 64'hFFFF_FF80, 64'h1_0000_0101, 2);

    // 4-byte packets that start one high word below E, each followed by a packet of the channel
    set_gap_channel(70, 0, 32'hFFFF_FFF0, 5000);
    send(70, LINE_A, 32'hFFFF_FFF0, 20);
    check_state(70, 64'h1_0000_0004, 64'h1_0000_0004, 0);
    align();
    send(70, LINE_B, 32'hFFFF_FFFE, 8);
    send(70, LINE_A, 32'h0000_0005, 3);
    send(70, LINE_B, 32'hFFFF_FFFA, 4);
    send(70, LINE_A, 32'h0000_0008, 2);
    heartbeat(70, LINE_B, 32'hFFFF_FFFF);
    send(70, LINE_A, 32'h0000_0009, 1);
    check_state(70, 64'h1_0000_000A, 64'h1_0000_000A, 0);
    align();
    send(70, LINE_A, 32'h0000_0010, 2);
    send(70, LINE_B, 32'hFFFF_FFFC, 16);
    send(70, LINE_A, 32'h0000_000D, 1);
    check_state(70, 64'h1_0000_000C, 64'h1_0000_0012, 2);
    align();
    send(70, LINE_B, 32'hFFFF_FFF8, 21);
    send(70, LINE_A, 32'h0000_000E, 2);
    check_state(70, 64'h1_0000_0012, 64'h1_0000_0012, 0);

    // the first gap expires into the release queue and a packet of the channel follows it
    pop_pct = 0;
    set_gap_channel(71, 0, 100, 1000);
    send(71, LINE_A, 100, 1);
    send(71, LINE_A, 105, 1);
    check_state(71, 101, 106, 1);
    appends_before = model[71].appends;
    align();
    timer(71, 0, 0);
    send(71, LINE_A, 106, 1);
    check_state(71, 107, 107, 0);
    if (model[71].appends != APPEND_W'(appends_before + 3))
      $fatal(1, "packet behind the expired first gap not queued behind its marker");
    pop_pct = 50;
    drain();
  endtask

  // the expiry names the gap as the model holds it once the packets ahead are in
  task automatic await_snapshot(int channel, int gap);
    wait_idle();
    timer(channel, gap, 0, EXPIRE_SNAPSHOT_WAIT);
  endtask

  // snapshot recovery, one step for each of its rules
  task automatic test_gap_snapshot();
    set_offers(100, 100, 100);
    pop_pct   = 0;
    fixed_len = 100;
    set_gap_channel(73, 0, 100, 1000);
    set_gap_channel(72, 0, 100, 1000);
    cfg[72].recovery_mode = RECOVERY_SNAPSHOT;

    // line policy, no session, no waiting gap, stale, inactive, wrong session
    snap(73, 1, 1, 1, 1, 50);
    snap(72, 1, 1, 1, 0, 50);
    send(72, LINE_A, 100, 2);
    send(72, LINE_A, 110, 2);
    check_state(72, 102, 112, 1);
    snap(72, 1, 2, 1, 0, 120);
    await_snapshot(72, 0);
    snap(72, 1, 2, 1, 0, 101);
    snap(72, 1, 2, 0, 0, 0);
    snap(72, 1, 2, 1, 0, 104, 'h5);

    // delivered, held and refused, then an end at or below E changes nothing
    snap(72, 1, 2, 1, 0, 104, 'h1);
    snap(72, 3, 2, 0, 0, 0);
    send(72, LINE_A, 102, 8);
    check_state(72, 112, 112, 0);
    send(72, LINE_A, 120, 2);
    snap(72, 5, 2, 0, 0, 0);
    set_offers(0, 100, 100);
    snap(72, 7, 1, 0, 0, 0);
    set_offers(100, 100, 100);
    snap(72, 8, 1, 0, 1, 0);
    check_state(72, 112, 122, 1);
    snap(72, 9, 1, 0, 1, 0);

    // begin and end in one packet: two gaps close and the third straddles C
    send(72, LINE_A, 125, 2);
    send(72, LINE_A, 130, 2);
    check_state(72, 112, 132, 3);
    await_snapshot(72, 2);
    snap(72, 11, 1, 1, 1, 127);
    check_state(72, 128, 132, 1);

    // the straddled gap needs a control element for the marker
    snap(72, 12, 1, 1, 0, 128);
    set_offers(100, 100, 0);
    snap(72, 13, 1, 0, 1, 0);
    check_state(72, 128, 132, 1);
    set_offers(100, 100, 100);
    snap(72, 14, 1, 0, 1, 0);
    check_state(72, 129, 132, 1);

    // a split keeps the waiting bit in both parts, and L lies above H at the end
    send(72, LINE_A, 140, 1);
    await_snapshot(72, 1);
    send(72, LINE_B, 135, 1);
    send(72, LINE_B, 129, 1);
    send(72, LINE_A, 132, 3);
    check_state(72, 136, 141, 1);
    snap(72, 15, 1, 1, 0, 150);
    send(72, LINE_B, 136, 4);
    check_state(72, 141, 141, 0);
    snap(72, 16, 1, 0, 1, 0);
    check_state(72, 151, 151, 0);

    // quiesce, restart and reset-state end the snapshot
    send(72, LINE_A, 160, 1);
    await_snapshot(72, 0);
    snap(72, 17, 1, 1, 0, 155);
    drive(make_event(EVENT_QUIESCE, 72));
    snap(72, 18, 1, 0, 1, 0);
    check_state(72, 161, 161, 0);
    send(72, LINE_A, 170, 1);
    await_snapshot(72, 0);
    snap(72, 19, 1, 1, 0, 165);
    send(72, LINE_A, 100, 1, 'h2);
    snap(72, 20, 1, 0, 1, 0);
    check_state(72, 101, 101, 0);
    send(72, LINE_A, 110, 1, 'h2);
    await_snapshot(72, 0);
    snap(72, 21, 1, 1, 0, 105);
    drive(make_event(EVENT_CHANNEL_RESET, 72));
    send(72, LINE_A, 100, 1, 'h3);
    snap(72, 22, 1, 0, 1, 0);
    check_state(72, 101, 101, 0);

    // begin, end and a live packet of the channel on consecutive cycles
    send(72, LINE_A, 110, 1, 'h3);
    await_snapshot(72, 0);
    align();
    snap(72, 23, 1, 1, 0, 104);
    snap(72, 24, 1, 0, 1, 0);
    send(72, LINE_A, 105, 1, 'h3);
    send(72, LINE_B, 104, 2, 'h3);
    check_state(72, 106, 111, 1);

    // an end right behind a begin that was refused for its session
    snap(72, 25, 1, 1, 0, 107);
    align();
    snap(72, 26, 1, 1, 0, 108, 'h9);
    snap(72, 27, 1, 0, 1, 0);
    check_state(72, 106, 111, 1);
    snap(72, 28, 1, 0, 1, 0);
    check_state(72, 108, 111, 1);

    // 4-byte last-applied sequences across the wrap
    set_gap_channel(74, 0, 32'hFFFF_FFF0, 1000);
    cfg[74].recovery_mode = RECOVERY_SNAPSHOT;
    send(74, LINE_A, 32'hFFFF_FFF0, 2);
    send(74, LINE_A, 32'h0000_0004, 1);
    check_state(74, 64'hFFFF_FFF2, 64'h1_0000_0005, 1);
    await_snapshot(74, 0);
    snap(74, 1, 1, 1, 1, 32'h0000_0001);
    check_state(74, 64'h1_0000_0002, 64'h1_0000_0005, 1);
    snap(74, 2, 1, 1, 1, 32'hFFFF_FFFF);
    snap(74, 3, 1, 1, 1, 32'h0000_0003, '0, 1);
    check_state(74, 64'h1_0000_0005, 64'h1_0000_0005, 0);

    // the carry of L + 1 alone moves the high word, and L behind E lowers it
    set_gap_channel(75, 0, 32'hFFFF_FFF0, 1000);
    cfg[75].recovery_mode = RECOVERY_SNAPSHOT;
    send(75, LINE_A, 32'hFFFF_FFF0, 2);
    send(75, LINE_A, 32'h0000_0004, 1);
    await_snapshot(75, 0);
    snap(75, 1, 1, 1, 1, 32'hFFFF_FFFF);
    check_state(75, 64'h1_0000_0000, 64'h1_0000_0005, 1);
    await_snapshot(75, 0);
    snap(75, 2, 1, 1, 1, 32'hFFFF_FFF0);
    check_state(75, 64'h1_0000_0000, 64'h1_0000_0005, 1);
    pop_pct = 50;
    drain();
  endtask

  // reset in mid-traffic, then a packet in the first cycle that takes one
  task automatic test_reset();
    random_run(1000, cycle + 300);
    do_reset(3);
    if (first_drive_cycle != ready_cycle)
      $fatal(
          1, "first packet after reset in cycle %0d, ready in %0d", first_drive_cycle, ready_cycle
      );
    drain();
  endtask

  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    now_ns = 1_000_000;
    next_tag = 0;
    fixed_len = 0;
    gap_mode = 0;
    pkt_valid = 1'b0;
    pkt = '0;
    rst_n = 1'b0;
    watermark = 14'd7936;
    cell_pct = 100;
    rec_pct = 0;
    ctrl_pct = 100;
    pop_pct = 50;
    next_cell = '0;
    next_ctrl = '0;
    for (int record = 0; record < NUM_GAP_RECORDS; record++) rec_tag_of[record] = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg[channel] = '0;
      seq64[channel] = 0;
      seq64_reply[channel] = 0;
      per_message[channel] = 0;
    end

    do_reset(4);
    test_decisions();
    test_copies();
    test_wrap();
    test_widths();
    test_sessions();
    test_events();
    test_reset();
    random_run(150_000);
    drain();
    do_reset(2);
    random_run(60_000);
    drain();

    // gaps, holds and the release queue
    do_reset(2);
    test_gap_rows();
    test_gap_runs();
    test_gap_refused_runs();
    test_gap_last_pop();
    test_gap_limits();
    test_gap_sessions();
    test_gap_forwarding();
    test_gap_snapshot();
    test_gap_discards();
    gap_mode = 1;
    set_offers(90, 80, 85);
    random_run(120_000);
    drain();
    set_offers(60, 30, 40);
    random_run(60_000);
    drain();

    // reset while gaps are open and packets are held
    random_run(4000, cycle + 2000);
    do_reset(3);
    if (first_drive_cycle != ready_cycle)
      $fatal(
          1, "first packet after reset in cycle %0d, ready in %0d", first_drive_cycle, ready_cycle
      );
    set_offers(90, 80, 85);
    random_run(20_000);
    drain();

    $display("decisions %0d entries %0d delivered %0d markers %0d duplicates %0d trims %0d",
             checked_dec, checked_dlv, delivered, markers, duplicates, trims);
    $display("stale %0d line policy %0d restarts %0d halts %0d skew samples %0d", stale_drops,
             line_drops, restarts, halts, skews);
    $display("holds %0d opens %0d fills %0d %0d %0d %0d merges %0d queued lost %0d no room %0d",
             holds, opens, fills[3], fills[2], fills[1], fills[0], merges, queued_lost, no_room);
    $display("refused at H, last gap extended %0d, gap opened %0d, merged %0d, runs past H %0d",
             refused_extends, refused_opens, refused_merges, refused_runs);
    $display("lost ranges behind a queued session start %0d", start_lost);
    $display("runs through a gap and held data %0d, marked segments they discarded %0d", runs,
             marked_runs);
    $display("list commands %0d timer markers %0d stale timers %0d", checked_cmd, timer_markers,
             stale_timers);
    $display("snapshot waits %0d, session %0d early %0d stale %0d inactive %0d cover %0d drops",
             snapshot_waits, snap_session, snap_early, snap_stale, snap_inactive, snap_cover_stale);
    $display(
        "snapshot delivered %0d held %0d no room %0d no control %0d unchanged %0d covered %0d straddled %0d",
        snap_delivered, snap_held, snap_no_room, snap_no_ctrl, snap_unchanged, snap_covered,
        snap_straddle);
    if ((trims == 0) || (restarts == 0) || (stale_drops == 0) || (skews == 0) || (markers == 0) ||
        (holds == 0) || (merges == 0) || (queued_lost == 0) || (start_lost == 0) ||
        (no_room == 0) || (timer_markers == 0) || (stale_timers == 0) || (fills[0] == 0) ||
        (runs == 0) || (marked_runs == 0) || (refused_runs == 0) ||
        (snapshot_waits == 0) ||
        (snap_session == 0) || (snap_early == 0) || (snap_stale == 0) || (snap_inactive == 0) ||
        (snap_cover_stale == 0) || (snap_delivered == 0) || (snap_held == 0) ||
        (snap_no_room == 0) || (snap_no_ctrl == 0) || (snap_unchanged == 0) ||
        (snap_covered == 0) || (snap_straddle == 0))
      $fatal(1, "a case class was never exercised");
    $display("PASS tb_dfh_seq");
    $finish;
  end

endmodule
