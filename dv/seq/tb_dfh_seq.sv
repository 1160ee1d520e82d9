module tb_dfh_seq;

  import dfh_pkg::*;

  localparam int LATENCY = 5;
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam longint unsigned TWO_32 = 64'h1_0000_0000;

  logic                           clk;
  logic                           rst_n;
  logic                           init_done;
  logic                           pkt_valid;
  seq_pkt_t                       pkt;
  logic                           dec_valid;
  port_decision_t                 dec;
  logic                           dlv_valid;
  dlv_entry_t                     dlv;
  logic                           cnt_valid;
  cnt_event_t                     cnt;
  logic                           status_valid;
  chan_status_t                   status;
  logic                           halt_valid;
  logic           [CHANNEL_W-1:0] halt_channel;

  dfh_seq dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_init_done   (init_done),
      .i_pkt_valid   (pkt_valid),
      .i_pkt         (pkt),
      .o_dec_valid   (dec_valid),
      .o_dec         (dec),
      .o_dlv_valid   (dlv_valid),
      .o_dlv         (dlv),
      .o_cnt_valid   (cnt_valid),
      .o_cnt         (cnt),
      .o_status_valid(status_valid),
      .o_status      (status),
      .o_halt_valid  (halt_valid),
      .o_halt_channel(halt_channel)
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
    bit session_valid;
    bit previous_valid;
    bit halted;
    bit a_seen;
    bit b_seen;
    bit a_stale;
    logic [SESSION_ID_W-1:0] current_id;
    logic [SESSION_ID_W-1:0] previous_id;
    longint unsigned frontier;
    longint unsigned last_a_ns;
    longint unsigned last_b_ns;
    longint unsigned last_a_seq;
    longint unsigned last_b_seq;
    logic [31:0] skew_ns;
  } model_state_t;

  model_state_t model[NUM_CHANNELS];
  chan_cfg_t cfg[NUM_CHANNELS];
  bit seq64[NUM_CHANNELS];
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

  exp_dec_t exp_dec[$];
  exp_dlv_t exp_dlv[$];
  exp_cnt_t exp_cnt[$];
  exp_status_t exp_status[$];
  exp_halt_t exp_halt[$];

  longint checked_dec;
  longint checked_dlv;
  longint delivered;
  longint markers;
  longint duplicates;
  longint stale_drops;
  longint line_drops;
  longint trims;
  longint restarts;
  longint halts;
  longint skews;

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
    if (seq64[p.channel]) return p.seq;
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

  // one input slot through the model
  function automatic void model_step(seq_pkt_t p, longint due);
    model_state_t st;
    exp_dec_t d;
    exp_cnt_t c;
    exp_status_t s;
    exp_halt_t h;
    dlv_entry_t entry;
    bit fresh;
    bit line_drop;
    bit start;
    bit restart;
    bit sequenced;
    longint unsigned first;
    longint unsigned last;
    longint unsigned from;
    longint signed since_a;

    st = model[p.channel];

    if (p.kind == EVENT_STATUS_READ) begin
      s.due = due;
      s.value.channel = p.channel;
      s.value.frontier = st.frontier;
      s.value.high_mark = st.frontier;
      s.value.skew_ns = st.skew_ns;
      s.value.last_a_ns = st.last_a_ns[31:0];
      s.value.last_b_ns = st.last_b_ns[31:0];
      s.value.open_gaps = 0;
      s.value.session_valid = st.session_valid;
      s.value.quiesced = !p.cfg.enable;
      s.value.halted = st.halted;
      s.value.a_stale = st.a_stale;
      exp_status.push_back(s);
      return;
    end
    if (p.kind == EVENT_QUIESCE) begin
      entry = entry_base(p);
      entry.kind = ITEM_QUIESCE;
      expect_dlv(entry, due);
      return;
    end
    if (p.kind == EVENT_CHANNEL_RESET) begin
      model[p.channel] = '{default: '0};
      return;
    end

    d.due = due;
    d.pkt = p;
    d.frontier = st.frontier;
    d.value.port = p.port;
    d.value.tag = p.tag;
    d.value.action = ACTION_DROP;
    d.value.reason = DROP_NONE;

    if (!p.hit) begin
      d.value.reason = DROP_LOOKUP_MISS;
      exp_dec.push_back(d);
      return;
    end
    if (!p.cfg.enable || st.halted) begin
      d.value.reason = DROP_DISABLED;
      exp_dec.push_back(d);
      return;
    end
    if (p.malformed) begin
      d.value.reason = DROP_MALFORMED;
      exp_dec.push_back(d);
      return;
    end

    c.due = due;
    c.value = '0;
    c.value.channel = p.channel;
    c.value.packet = 1'b1;
    c.value.line = p.line;

    // arrival time and line policy
    since_a = longint'(p.timestamp - st.last_a_ns);
    fresh = st.a_seen && (since_a < longint'({32'd0, p.cfg.staleness_ns}));
    if (p.line == LINE_A) begin
      st.last_a_ns = p.timestamp;
      st.a_seen = 1;
      st.a_stale = 0;
    end else if (p.line == LINE_B) begin
      st.last_b_ns = p.timestamp;
      st.b_seen = 1;
      st.a_stale = !fresh;
    end
    line_drop = (p.line == LINE_SNAPSHOT) ||
        ((p.line == LINE_B) && ((p.cfg.arb_mode == ARB_SINGLE_LINE) ||
                                ((p.cfg.arb_mode == ARB_A_PRIMARY) && fresh)));

    start = 0;
    restart = 0;
    sequenced = 0;
    first = st.session_valid ? first_of(p, st.frontier) : p.seq;

    if (line_drop) begin
      d.value.reason = DROP_LINE_POLICY;
      line_drops++;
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

    if (start) begin
      sequenced = 1;
      if (restart) begin
        st.previous_valid = 1;
        st.previous_id = st.current_id;
        restarts++;
      end
      st.session_valid = 1;
      st.current_id = p.session_id;
      if (p.cfg.join_on_first) begin
        st.frontier = p.seq;
        first = p.seq;
      end else begin
        st.frontier = {32'd0, p.cfg.first_seq};
        first = first_of(p, st.frontier);
      end
    end

    if (sequenced) begin
      if (p.heartbeat) begin
        if (first > st.frontier) begin
          marker_entry(p, st.frontier, first - st.frontier, start, due);
          c.value.gap  = 1;
          c.value.lost = first - st.frontier;
          st.frontier  = first;
        end else if (start) begin
          marker_entry(p, st.frontier, 0, 1, due);
        end
      end else begin
        last = first + p.count;
        if (last <= st.frontier) begin
          d.value.reason = DROP_DUPLICATE;
          c.value.duplicate = 1;
          duplicates++;
          if (start) marker_entry(p, st.frontier, 0, 1, due);
        end else begin
          from = (first > st.frontier) ? first : st.frontier;
          entry = entry_base(p);
          entry.kind = ITEM_PACKET;
          entry.port = p.port;
          entry.tag = p.tag;
          entry.line = p.line;
          entry.flags[FLAG_RECOVERED] = (p.line == LINE_RETRANS);
          entry.session_start = start;
          entry.lost_before = (first > st.frontier) ? first - st.frontier : 0;
          entry.seq = from;
          entry.count = last - from;
          entry.head_skip = COUNT_W'(from - first);
          entry.timestamp = p.timestamp;
          entry.payload_len = p.payload_len;
          entry.framing = p.framing;
          expect_dlv(entry, due);
          if (from != first) trims++;
          delivered++;
          d.value.action = ACTION_DELIVER;
          c.value.gap = (first > st.frontier);
          c.value.lost = entry.lost_before;
          if (p.line == LINE_RETRANS) c.value.recovered = COUNT_W'(last - from);
          st.frontier = last;
        end
      end
    end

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

    exp_dec.push_back(d);
    exp_cnt.push_back(c);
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
            dut.s1_valid_r,
            dut.s2_valid_r,
            dut.s3_valid_r,
            dut.s4_dec_valid_r,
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
              seq64[exp_dec[0].pkt.channel],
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
    p.seq = seq64[channel] ? seq : {32'd0, seq[31:0]};
    p.seq_64 = seq64[channel];
    p.count = COUNT_W'(count);
    p.heartbeat = heartbeat;
    p.session_id = session_id;
    p.timestamp = timestamp;
    p.payload_len = LEN_W'($urandom_range(18, 1400));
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

  // one driver takes queued slots in order; packets skip the free eighth cycle
  seq_pkt_t stim_q[$];

  longint first_drive_cycle;
  longint ready_cycle;

  always @(negedge clk) begin
    if (rst_n && init_done && (ready_cycle < 0)) ready_cycle = cycle;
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

  task automatic drain();
    idle(LATENCY + 2);
    if (exp_dec.size() || exp_dlv.size() || exp_cnt.size() || exp_status.size() || exp_halt.size())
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
    c.first_seq = first_seq;
    cfg[channel] = c;
    seq64[channel] = wide;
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
    for (int channel = 0; channel < NUM_CHANNELS; channel++) model[channel] = '{default: '0};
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

  // the sequencer tells a 4-byte field from an 8-byte one by its high word, so a
  // 64-bit feed below 2^32 moves in small steps only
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
    if (wide && ($urandom_range(0, 1) == 0)) begin
      cfg[channel].join_on_first = 1;
      feed[index] = {32'($urandom_range(0, 4)), first};
    end else begin
      feed[index] = first;
    end
    feed_session[index] = {$urandom(), $urandom()};
    old_session[index]  = feed_session[index] + 1;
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
      end else begin
        idle($urandom_range(0, 3));
      end
    end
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
    pkt_valid = 1'b0;
    pkt = '0;
    rst_n = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg[channel] = '0;
      seq64[channel] = 0;
      per_message[channel] = 0;
    end

    do_reset(4);
    test_decisions();
    test_copies();
    test_wrap();
    test_sessions();
    test_events();
    test_reset();
    random_run(150_000);
    drain();
    do_reset(2);
    random_run(60_000);
    drain();

    $display("decisions %0d entries %0d delivered %0d markers %0d duplicates %0d trims %0d",
             checked_dec, checked_dlv, delivered, markers, duplicates, trims);
    $display("stale %0d line policy %0d restarts %0d halts %0d skew samples %0d", stale_drops,
             line_drops, restarts, halts, skews);
    if ((trims == 0) || (restarts == 0) || (stale_drops == 0) || (skews == 0) || (markers == 0))
      $fatal(1, "a case class was never exercised");
    $display("PASS tb_dfh_seq");
    $finish;
  end

endmodule
