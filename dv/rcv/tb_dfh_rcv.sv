`timescale 1ns / 1ps

module tb_dfh_rcv;

  import dfh_pkg::*;

  // a short microsecond keeps the top wheel level within reach of a run
  localparam int CYCLES_PER_US = 32;
  localparam int LAG_LIMIT = 24;
  localparam int EARLY_US = 2;
  localparam int LATE_US = LAG_LIMIT + 3;
  localparam int STALE_GRACE = 64 * CYCLES_PER_US;
  localparam longint WATCHDOG_CYCLES = 12_000_000;
  localparam int RECORDS = NUM_GAP_RECORDS;

  logic clk;
  logic rst_n;
  logic init_done;
  logic [GAP_UPDATES-1:0] upd_valid;
  gap_update_t [GAP_UPDATES-1:0] upd;
  logic event_valid;
  logic event_ready;
  seq_event_t event_out;
  logic req_tvalid;
  logic req_tready;
  logic [REQ_DATA_W-1:0] req_tdata;
  logic [REQ_KEEP_W-1:0] req_tkeep;
  logic req_tlast;
  logic [PORT_W-1:0] req_tdest;
  logic reg_valid;
  logic reg_ready;
  logic reg_write;
  logic [12:0] reg_addr;
  logic [31:0] reg_wdata;
  logic reg_rvalid;
  logic [31:0] reg_rdata;
  logic [GAP_REC_W:0] open_gaps;
  logic [31:0] now_us;
  logic step;
  logic long_stop;
  logic busy;
  logic stall;

  dfh_rcv_time #(
      .CYCLES_PER_US(CYCLES_PER_US)
  ) time_base (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_engine_clk_en(1'b1),
      .o_now_us       (now_us),
      .o_step         (step),
      .o_long_stop    (long_stop)
  );

  // a time base with short laps, so that the long stop is reached in a run
  localparam int LAP_CYCLES_PER_US = 2;
  localparam int LAP_BIT = 3;
  logic lap_engine_clk_en;
  logic [31:0] lap_now_us;
  logic lap_step;
  logic lap_long_stop;
  bit lap_done;

  dfh_rcv_time #(
      .CYCLES_PER_US(LAP_CYCLES_PER_US),
      .LAP_BIT      (LAP_BIT)
  ) lap_time_base (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_engine_clk_en(lap_engine_clk_en),
      .o_now_us       (lap_now_us),
      .o_step         (lap_step),
      .o_long_stop    (lap_long_stop)
  );

  dfh_rcv #(
      .LAG_LIMIT(LAG_LIMIT)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_init_done  (init_done),
      .i_now_us     (now_us),
      .i_step       (step),
      .i_long_stop  (long_stop),
      .i_upd_valid  (upd_valid),
      .i_upd        (upd),
      .o_event_valid(event_valid),
      .i_event_ready(event_ready),
      .o_event      (event_out),
      .o_req_tvalid (req_tvalid),
      .i_req_tready (req_tready),
      .o_req_tdata  (req_tdata),
      .o_req_tkeep  (req_tkeep),
      .o_req_tlast  (req_tlast),
      .o_req_tdest  (req_tdest),
      .i_reg_valid  (reg_valid),
      .o_reg_ready  (reg_ready),
      .i_reg_write  (reg_write),
      .i_reg_addr   (reg_addr),
      .i_reg_wdata  (reg_wdata),
      .o_reg_rvalid (reg_rvalid),
      .o_reg_rdata  (reg_rdata),
      .o_stall      (stall),
      .o_busy       (busy)
  );

  assign open_gaps = dut.u_wheel.open_count_r;

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  function automatic longint us_to_cycles(longint us);
    return us * CYCLES_PER_US;
  endfunction

  // session model, as written to the registers
  typedef struct {
    bit enable;
    bit snapshot_request;
    bit insert_id;
    int template_len;
    int egress;
    int ip_offset;
    int seq_offset;
    bit seq_64;
    bit seq_big;
    int count_offset;
    bit count_32;
    bit count_big;
    int id_offset;
    int id_len;
    longint max_count;
    int retry_limit;
    int first_backoff;
    int token_interval;
    int bucket_depth;
    logic [7:0] template_bytes[64];
  } session_t;

  session_t sessions[NUM_SESSIONS];

  function automatic logic [31:0] session_word(int s, int word);
    session_t c = sessions[s];
    case (word)
      0:
      return 32'(c.enable) | (32'(c.snapshot_request) << 1) | (32'(c.insert_id) << 2) |
          (32'(c.template_len) << 8) | (32'(c.egress) << 16) | (32'(c.ip_offset) << 24);
      1:
      return 32'(c.seq_offset) | (32'(c.seq_64) << 8) | (32'(c.seq_big) << 9) |
          (32'(c.count_offset) << 16) | (32'(c.count_32) << 24) | (32'(c.count_big) << 25);
      2: return 32'(c.id_offset) | (32'(c.id_len) << 8);
      3: return 32'(c.max_count);
      4: return 32'(c.retry_limit) | (32'(c.first_backoff) << 8);
      5: return 32'(c.token_interval) | (32'(c.bucket_depth) << 16);
      default: return 32'h0;
    endcase
  endfunction

  // a complete frame: Ethernet (one VLAN tag on some sessions), IPv4 with or without options, UDP
  task automatic make_session(int s, bit id_on, int backoff, int limit, longint max_count,
                              int interval, int depth, bit snapshot_request);
    session_t c;
    int ihl;
    int udp_offset;
    int seq_w;
    int count_w;
    c.enable = 1'b1;
    c.snapshot_request = snapshot_request;
    c.egress = $urandom_range(7);
    c.ip_offset = (s % 3 == 0) ? 18 : 14;
    ihl = (s % 4 == 1) ? 6 : 5;
    udp_offset = c.ip_offset + 4 * ihl;
    c.seq_64 = (s % 2 == 0);
    c.seq_big = (s % 5 != 3);
    c.count_32 = (s % 3 == 1);
    c.count_big = (s % 2 == 1);
    seq_w = c.seq_64 ? 8 : 4;
    count_w = c.count_32 ? 4 : 2;
    c.seq_offset = udp_offset + 8;
    c.count_offset = c.seq_offset + seq_w;
    c.insert_id = id_on;
    c.id_offset = c.count_offset + count_w;
    c.id_len = id_on ? ((64 - c.id_offset > 16) ? 16 : 64 - c.id_offset) : 0;
    c.template_len = id_on ? 64 : $urandom_range(c.count_offset + count_w, 64);
    c.max_count = max_count;
    c.retry_limit = limit;
    c.first_backoff = backoff;
    c.token_interval = interval;
    c.bucket_depth = depth;
    for (int index = 0; index < 64; index++) c.template_bytes[index] = 8'($urandom);
    if (c.ip_offset == 18) begin
      c.template_bytes[12] = 8'h81;
      c.template_bytes[13] = 8'h00;
    end
    c.template_bytes[c.ip_offset-2] = 8'h08;
    c.template_bytes[c.ip_offset-1] = 8'h00;
    c.template_bytes[c.ip_offset] = 8'(8'h40 | ihl);
    c.template_bytes[c.ip_offset+9] = 8'd17;
    c.template_bytes[udp_offset+2] = 8'h70;
    c.template_bytes[udp_offset+3] = 8'(s);
    sessions[s] = c;
  endtask

  // register port, one access at a time as dfh_csr issues them
  task automatic reg_access(bit write, int addr, logic [31:0] data, output logic [31:0] value);
    int waited;
    @(negedge clk);
    reg_valid = 1'b1;
    reg_write = write;
    reg_addr = 13'(addr);
    reg_wdata = data;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 200) $fatal(1, "register access at %h not taken", addr);
    end while (!reg_ready);
    @(negedge clk);
    reg_valid = 1'b0;
    value = 'x;
    if (!write) begin
      waited = 0;
      while (!reg_rvalid) begin
        @(posedge clk);
        #0.1;
        waited++;
        if (waited > 20) $fatal(1, "register read at %h not answered", addr);
      end
      value = reg_rdata;
    end
  endtask

  task automatic reg_write_word(int addr, logic [31:0] data);
    logic [31:0] unused;
    reg_access(1'b1, addr, data, unused);
  endtask

  task automatic reg_check(int addr, logic [31:0] expected);
    logic [31:0] value;
    reg_access(1'b0, addr, '0, value);
    if (value !== expected) $fatal(1, "register %h reads %h, expected %h", addr, value, expected);
    reads_checked++;
  endtask

  task automatic program_session(int s);
    for (int word = 0; word < 8; word++) reg_write_word('h20 * s + 4 * word, session_word(s, word));
    for (int word = 0; word < 16; word++) begin
      logic [31:0] value;
      for (int index = 0; index < 4; index++) begin
        value[8*index+:8] = sessions[s].template_bytes[4*word+index];
      end
      reg_write_word('h1000 + 'h40 * s + 4 * word, value);
    end
  endtask

  // gap records as the channel pipeline keeps them
  typedef struct {
    bit open;
    int channel;
    int tag;
    longint start;
    longint end_seq;
    longint open_start;
    longint open_end;
    int session;
    recovery_mode_e mode;
    int line_wait;
    int bound;
    longint open_cycle;
    longint change_cycle;
    longint previous_start;
    int attempts;
    longint attempt_cycle;
    longint burst_next;
    bit timed;
    bit final_seen;
    longint final_cycle;
    int stale_tag;
    longint close_cycle;
    int frames;
    bit close_on_line_wait;
    bit keep;
    longint split_cycle;
    longint retry_limit_cycle;
  } record_t;

  record_t records[RECORDS];
  logic [SESSION_ID_W-1:0] channel_ids[NUM_CHANNELS];
  int next_tag[RECORDS];
  int free_records[$];

  function automatic int reply_port_of(int channel);
    return 'h4000 + channel;
  endfunction

  // update driver, up to four per cycle in order, at most one per cycle on average
  localparam int UPDATE_CREDIT = 24;
  gap_update_t update_queue[$];
  int update_credit;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid <= '0;
      update_credit = UPDATE_CREDIT;
    end else begin
      int lanes;
      if (update_credit < UPDATE_CREDIT) update_credit++;
      lanes = $urandom_range(1, GAP_UPDATES);
      if (lanes > update_credit) lanes = update_credit;
      if (lanes > update_queue.size()) lanes = update_queue.size();
      update_credit -= lanes;
      for (int lane = 0; lane < GAP_UPDATES; lane++) begin
        if ((lane < lanes) && (update_queue.size() > 0)) begin
          gap_update_t update;
          update = update_queue.pop_front();
          if ($test$plusargs("trace")) begin
            $display("%0d update %s record %0d tag %0d", cycle, update.op.name(), update.record,
                     update.tag);
          end
          upd[lane] <= update;
          upd_valid[lane] <= 1'b1;
        end else begin
          gap_update_t idle;
          idle = '0;
          idle.op = gap_update_e'($urandom_range(3));
          idle.record = GAP_REC_W'($urandom);
          idle.parent = GAP_REC_W'($urandom);
          upd[lane] <= idle;
          upd_valid[lane] <= 1'b0;
        end
      end
    end
  end

  function automatic gap_update_t new_update(gap_update_e op, int record);
    gap_update_t update;
    update = '0;
    update.op = op;
    update.record = GAP_REC_W'(record);
    update.channel = CHANNEL_W'(records[record].channel);
    update.tag = TAG_W'(records[record].tag);
    update.start = records[record].start;
    update.end_seq = records[record].end_seq;
    update.session_id = channel_ids[records[record].channel];
    update.cfg.recovery_mode = records[record].mode;
    update.cfg.recovery_session = SESSION_W'(records[record].session);
    update.cfg.reply_port = 16'(reply_port_of(records[record].channel));
    update.cfg.line_wait_us = 24'(records[record].line_wait);
    update.cfg.gap_bound_us = 24'(records[record].bound);
    update.cfg.enable = 1'b1;
    return update;
  endfunction

  function automatic void reset_record(int record);
    records[record].attempts = 0;
    records[record].attempt_cycle = 0;
    records[record].burst_next = records[record].start;
    records[record].final_seen = 1'b0;
    records[record].frames = 0;
    records[record].change_cycle = cycle;
    records[record].previous_start = records[record].start;
    records[record].retry_limit_cycle = 0;
    records[record].final_cycle = 0;
  endfunction

  // a new tag and range for a record leaving the free list
  function automatic void take_record(int record, longint start, longint end_seq);
    records[record].stale_tag = records[record].tag;
    records[record].tag = next_tag[record];
    next_tag[record] = (next_tag[record] + 1) % 256;
    records[record].start = start;
    records[record].end_seq = end_seq;
    records[record].open_start = start;
    records[record].open_end = end_seq;
  endfunction

  function automatic int open_gap(int channel, longint start, longint end_seq, int session,
                                  recovery_mode_e mode, int line_wait, int bound, bit timed);
    int record;
    if (free_records.size() == 0) return -1;
    record = free_records.pop_front();
    if (record < 0) return -1;
    take_record(record, start, end_seq);
    records[record].open = 1'b1;
    records[record].channel = channel;
    records[record].session = session;
    records[record].mode = mode;
    records[record].line_wait = line_wait;
    records[record].bound = bound;
    records[record].open_cycle = cycle;
    // frames of a token-limited session may wait, so only their bounds are timed
    records[record].timed = timed && (sessions[session].token_interval == 0);
    records[record].close_on_line_wait = ($urandom_range(1) == 0);
    records[record].keep = 1'b0;
    records[record].split_cycle = -STALE_GRACE;
    reset_record(record);
    update_queue.push_back(new_update(GUPD_OPEN, record));
    return record;
  endfunction

  function automatic void close_gap(int record);
    if (!records[record].open) return;
    records[record].open = 1'b0;
    records[record].close_cycle = cycle;
    records[record].stale_tag = records[record].tag;
    update_queue.push_back(new_update(GUPD_CLOSE, record));
    free_records.push_back(record);
  endfunction

  function automatic void change_gap(int record, longint start, longint end_seq);
    records[record].previous_start = records[record].start;
    records[record].start = start;
    records[record].end_seq = end_seq;
    // a raised end widens what requests of the record may cover
    if (end_seq > records[record].open_end) records[record].open_end = end_seq;
    records[record].change_cycle = cycle;
    update_queue.push_back(new_update(GUPD_CHANGE, record));
  endfunction

  // the lower part keeps the record, the upper part [middle, end) takes a new one
  function automatic int split_gap(int parent, longint lower_end, longint middle);
    longint upper_end;
    if (free_records.size() == 0) return -1;
    upper_end = records[parent].end_seq;
    change_gap(parent, records[parent].start, lower_end);
    return split_upper(parent, middle, upper_end);
  endfunction

  // the split update alone, behind a change of the parent that lowered its end
  function automatic int split_upper(int parent, longint middle, longint upper_end);
    int record;
    record = free_records.pop_front();
    records[record] = records[parent];
    take_record(record, middle, upper_end);
    records[record].burst_next = upper_end;
    records[record].change_cycle = cycle;
    records[record].previous_start = middle;
    records[record].split_cycle = cycle;
    records[record].frames = 0;
    begin
      gap_update_t update;
      update = new_update(GUPD_SPLIT, record);
      update.parent = GAP_REC_W'(parent);
      update_queue.push_back(update);
    end
    return record;
  endfunction

  // the record that the next open or split takes
  function automatic void take_next(int record);
    int found[$];
    found = free_records.find_first_index(item) with (item == record);
    if (found.size() == 0) $fatal(1, "record %0d is not free", record);
    free_records.delete(found[0]);
    free_records.push_front(record);
  endfunction

  // expected expiries, checked against the record's own clock
  longint events_checked;
  longint stale_events;
  longint bound_events;
  longint line_wait_events;
  longint retry_limit_events;
  longint snapshot_wait_events;
  int close_delay[$];
  int close_record[$];

  function automatic void check_elapsed(int record, string what, longint since, longint nominal_us);
    longint elapsed;
    elapsed = cycle - since;
    if ((elapsed < us_to_cycles(
            nominal_us - EARLY_US
        )) || (elapsed > us_to_cycles(
            nominal_us + LATE_US
        ))) begin
      $fatal(
          1,
          "record %0d %s after %0d cycles, expected %0d us (channel %0d session %0d mode %0d attempts %0d opened at %0d)",
          record, what, elapsed, nominal_us, records[record].channel, records[record].session,
          records[record].mode, records[record].attempts, records[record].open_cycle);
    end
  endfunction

  function automatic longint backoff_us(int session, int shift);
    longint value;
    value = longint'(sessions[session].first_backoff) << shift;
    return (value > 'hFF0000) ? 'hFF0000 : value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && event_valid && event_ready) begin
      int record;
      int tag;
      expire_reason_e reason;
      record = int'(event_out.gap_record);
      tag = int'(event_out.arg[7:0]);
      reason = expire_reason_e'(event_out.arg[9:8]);
      if ((event_out.kind != EVENT_TIMER) || (event_out.arg[31:10] != 0)) $fatal(1, "event format");
      if (records[record].open && (records[record].tag == tag)) begin
        if (int'(event_out.channel) != records[record].channel) $fatal(1, "event channel");
        if (records[record].final_seen && (reason != EXPIRE_BOUND)) begin
          $fatal(1, "record %0d expired after its last expiry", record);
        end
        events_checked++;
        case (reason)
          EXPIRE_BOUND: begin
            check_elapsed(record, "bound", records[record].open_cycle, records[record].bound);
            if (records[record].final_cycle < 0) $fatal(1, "record %0d bound expiry twice", record);
            records[record].final_cycle = -1;
            bound_events++;
            records[record].final_seen = 1'b1;
          end
          EXPIRE_LINE_WAIT: begin
            if ((records[record].mode != RECOVERY_MARK_LOST) || (records[record].attempts != 0)) begin
              $fatal(1, "line wait expiry in mode %0d", records[record].mode);
            end
            check_elapsed(record, "line wait", records[record].open_cycle,
                          (records[record].line_wait < records[record].bound) ?
                              records[record].line_wait : records[record].bound);
            line_wait_events++;
            records[record].attempts = 1;
          end
          EXPIRE_RETRY_LIMIT: begin
            int limit;
            limit = sessions[records[record].session].retry_limit;
            if (records[record].mode != RECOVERY_RETRANS) $fatal(1, "retry limit without requests");
            if (records[record].timed) begin
              if (records[record].attempts != limit + 1) begin
                $fatal(1, "record %0d retry limit after %0d attempts, limit %0d", record,
                       records[record].attempts, limit);
              end
              check_elapsed(record, "retry limit", records[record].attempt_cycle, backoff_us(
                            records[record].session, limit));
            end
            records[record].retry_limit_cycle = cycle;
            retry_limit_events++;
            records[record].final_seen = 1'b1;
          end
          EXPIRE_SNAPSHOT_WAIT: begin
            if ((records[record].mode != RECOVERY_SNAPSHOT) || (records[record].attempts != 0)) begin
              $fatal(1, "snapshot wait of record %0d in mode %0d", record, records[record].mode);
            end
            check_elapsed(record, "snapshot wait", records[record].open_cycle,
                          (records[record].line_wait < records[record].bound) ?
                              records[record].line_wait : records[record].bound);
            records[record].attempts = 1;
            snapshot_wait_events++;
          end
          default: $fatal(1, "unknown expiry reason");
        endcase
        // the pipeline turns the gap into a marker a little later, but a snapshot wait only
        // marks the gap
        if ((reason == EXPIRE_BOUND) || (reason == EXPIRE_RETRY_LIMIT) ||
            ((reason == EXPIRE_LINE_WAIT) && records[record].close_on_line_wait)) begin
          records[record].final_seen = 1'b1;
          close_record.push_back(record);
          close_delay.push_back(int'(cycle) + $urandom_range(1, 40));
        end
      end else if ((records[record].stale_tag == tag) &&
                   (cycle - records[record].close_cycle < STALE_GRACE)) begin
        stale_events++;
      end else begin
        $fatal(1, "expiry of record %0d tag %0d that is not open", record, tag);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      while ((close_delay.size() > 0) && (close_delay[0] <= int'(cycle))) begin
        void'(close_delay.pop_front());
        close_gap(close_record.pop_front());
      end
    end
  end

  // every open gap expires within its bound
  always @(posedge clk) begin
    if (rst_n && (cycle % 64 == 0)) begin
      for (int record = 0; record < RECORDS; record++) begin
        if (records[record].open && !records[record].final_seen &&
            (cycle - records[record].open_cycle >
             us_to_cycles(
                records[record].bound + LATE_US
            ))) begin
          $fatal(1, "record %0d open past its bound of %0d us", record, records[record].bound);
        end
      end
    end
  end

  // request frames, with the cycle of the first valid beat, which a held port does not delay
  logic [7:0] frame_bytes[$];
  longint frame_cycle;
  longint frame_built;
  bit frame_started;
  longint frames_checked;
  longint attempts_checked;
  longint stale_frames;
  longint session_frames[NUM_SESSIONS][$];
  int split_frames;

  // sequences requested while their gap was open, per channel
  bit requested[longint];

  function automatic longint coverage_key(int channel, longint seq);
    return (longint'(channel) << 40) + seq;
  endfunction

  function automatic void check_covered(int channel, longint first, longint last, string what);
    for (longint seq = first; seq < last; seq++) begin
      if (!requested.exists(coverage_key(channel, seq))) begin
        $fatal(1, "%s: sequence %0d of channel %0d was never requested", what, seq, channel);
      end
    end
  endfunction

  function automatic logic [15:0] word16(int index);
    return {frame_bytes[index], frame_bytes[index+1]};
  endfunction

  // plain ones' complement sum of 16-bit words over a byte range
  function automatic logic [15:0] ones_sum(int first, int last, logic [31:0] extra);
    logic [31:0] sum;
    sum = extra;
    for (int index = first; index < last; index += 2) begin
      sum += {frame_bytes[index], (index + 1 < last) ? frame_bytes[index+1] : 8'h00};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return sum[15:0];
  endfunction

  function automatic longint field_value(int offset, int width, bit big);
    longint value;
    value = 0;
    for (int index = 0; index < width; index++) begin
      if (big) value = (value << 8) | longint'(frame_bytes[offset+index]);
      else value |= longint'(frame_bytes[offset+index]) << (8 * index);
    end
    return value;
  endfunction

  function automatic void check_frame(int dest);
    int s;
    int len;
    int ip_offset;
    int ihl;
    int udp_offset;
    int seq_w;
    int count_w;
    int channel;
    int record;
    longint seq;
    longint count;
    longint full_seq;
    bit filled[64];
    session_t c;
    len = frame_bytes.size();

    // the session's template is found by its UDP destination port
    ip_offset = ((frame_bytes[12] == 8'h81) && (frame_bytes[13] == 8'h00)) ? 18 : 14;
    ihl = frame_bytes[ip_offset] & 8'h0F;
    udp_offset = ip_offset + 4 * ihl;
    if (frame_bytes[udp_offset+2] != 8'h70) $fatal(1, "frame from no template");
    s = frame_bytes[udp_offset+3];
    c = sessions[s];
    if ((len != c.template_len) || (dest != c.egress)) $fatal(1, "frame length or egress");

    // lengths and checksums
    if (word16(ip_offset + 2) != 16'(len - ip_offset)) $fatal(1, "IPv4 total length");
    if (word16(udp_offset + 4) != 16'(len - udp_offset)) $fatal(1, "UDP length");
    if (ones_sum(ip_offset, ip_offset + 4 * ihl, 0) != 16'hFFFF) $fatal(1, "IPv4 header checksum");
    if (word16(udp_offset + 6) == 16'h0000) $fatal(1, "UDP checksum left zero");
    if (ones_sum(
            udp_offset,
            len,
            32'(word16(
                ip_offset + 12
            )) + 32'(word16(
                ip_offset + 14
            )) + 32'(word16(
                ip_offset + 16
            )) + 32'(word16(
                ip_offset + 18)) + 32'd17 + 32'(len - udp_offset)
        ) != 16'hFFFF) begin
      $fatal(1, "UDP checksum");
    end

    // inserted fields
    seq_w = c.seq_64 ? 8 : 4;
    count_w = c.count_32 ? 4 : 2;
    seq = field_value(c.seq_offset, seq_w, c.seq_big);
    count = field_value(c.count_offset, count_w, c.count_big);
    channel = int'(word16(udp_offset)) - 'h4000;
    if ((channel < 0) || (channel >= NUM_CHANNELS)) $fatal(1, "reply port %h", word16(udp_offset));
    foreach (filled[index]) filled[index] = 1'b0;
    for (int index = 0; index < seq_w; index++) filled[c.seq_offset+index] = 1'b1;
    for (int index = 0; index < count_w; index++) filled[c.count_offset+index] = 1'b1;
    for (int index = 0; index < 2; index++) begin
      filled[ip_offset+2+index]  = 1'b1;
      filled[ip_offset+10+index] = 1'b1;
      filled[udp_offset+index]   = 1'b1;
      filled[udp_offset+4+index] = 1'b1;
      filled[udp_offset+6+index] = 1'b1;
    end
    if (c.insert_id) begin
      for (int index = 0; index < c.id_len; index++) begin
        filled[c.id_offset+index] = 1'b1;
        if (frame_bytes[c.id_offset+index] != channel_ids[channel][8*index+:8]) begin
          $fatal(1, "session id byte %0d", index);
        end
      end
    end
    for (int index = 0; index < len; index++) begin
      if (!filled[index] && (frame_bytes[index] != c.template_bytes[index])) begin
        $fatal(1, "template byte %0d changed", index);
      end
    end

    // the record of this channel whose range holds the request, by its current range first
    // a 4-byte field carries the low half of the sequence
    record = -1;
    for (int candidate = 0; candidate < RECORDS; candidate++) begin
      logic [63:0] offset;
      offset = (seq - records[candidate].start) & (c.seq_64 ? -64'sd1 : 64'hFFFF_FFFF);
      if (records[candidate].open && (records[candidate].channel == channel) &&
          (records[candidate].session == s) &&
          (offset < 64'(records[candidate].end_seq - records[candidate].start))) begin
        record   = candidate;
        full_seq = records[candidate].start + offset;
      end
    end
    // then a record closed just now whose last range holds it, ahead of the wider range that
    // the lower part of a split still keeps from its opening
    for (int candidate = 0; (candidate < RECORDS) && (record < 0); candidate++) begin
      logic [63:0] offset;
      offset = (seq - records[candidate].start) & (c.seq_64 ? -64'sd1 : 64'hFFFF_FFFF);
      if (!records[candidate].open && (records[candidate].channel == channel) &&
          (records[candidate].session == s) &&
          (cycle - records[candidate].close_cycle < STALE_GRACE) &&
          (offset < 64'(records[candidate].end_seq - records[candidate].start))) begin
        record   = candidate;
        full_seq = records[candidate].start + offset;
      end
    end
    for (int candidate = 0; (candidate < RECORDS) && (record < 0); candidate++) begin
      logic [63:0] offset;
      offset = (seq - records[candidate].open_start) & (c.seq_64 ? -64'sd1 : 64'hFFFF_FFFF);
      if ((records[candidate].channel == channel) && (records[candidate].session == s) &&
          (offset < 64'(records[candidate].open_end - records[candidate].open_start)) &&
          (records[candidate].open ||
           (cycle - records[candidate].close_cycle < STALE_GRACE))) begin
        record   = candidate;
        full_seq = records[candidate].open_start + offset;
      end
    end
    if (record >= 0) seq = full_seq;
    if ((record >= 0) && records[record].open && !records[record].final_seen) begin
      for (longint index = 0; index < count; index++)
      requested[coverage_key(channel, seq+index)] = 1'b1;
    end
    if (record < 0) begin
      foreach (frame_bytes[index]) $write("%02h ", frame_bytes[index]);
      $display("");
      foreach (records[candidate]) begin
        if (records[candidate].open) begin
          $display("open %0d channel %0d session %0d [%0d, %0d)", candidate,
                   records[candidate].channel, records[candidate].session,
                   records[candidate].start, records[candidate].end_seq);
        end
      end
      $fatal(1, "request %0d+%0d of channel %0d session %0d matches no gap", seq, count, channel,
             s);
    end
    if ((count < 1) || (count > c.max_count) || (seq + count > records[record].open_end)) begin
      $fatal(1, "request %0d+%0d outside the gap or above the maximum", seq, count);
    end
    if ($test$plusargs("trace")) begin
      $display("%0d frame record %0d seq %0d count %0d attempts %0d burst %0d gap [%0d, %0d)",
               frame_cycle, record, seq, count, records[record].attempts,
               records[record].burst_next, records[record].start, records[record].end_seq);
    end
    session_frames[s].push_back(frame_cycle);
    frames_checked++;
    if (!records[record].open) begin
      stale_frames++;
      return;
    end
    if (records[record].mode == RECOVERY_SNAPSHOT) begin
      // like a retransmission request, one built just before a change still has the old start
      if (!c.snapshot_request || (records[record].frames != 0) ||
          ((seq != records[record].start) &&
           ((seq != records[record].previous_start) ||
            (frame_built - records[record].change_cycle >= 64)))) begin
        $fatal(1, "snapshot request");
      end
      if ((count != ((records[record].end_seq - seq < c.max_count) ?
                     records[record].end_seq - seq : c.max_count)) &&
          (frame_built - records[record].change_cycle >= 64)) begin
        $fatal(1, "snapshot request %0d+%0d for gap [%0d, %0d)", seq, count, records[record].start,
               records[record].end_seq);
      end
      if (records[record].timed) begin
        check_elapsed(record, "snapshot request", records[record].open_cycle,
                      records[record].line_wait);
      end
      records[record].frames++;
      return;
    end

    // a burst continues where it left off, or past what progress removed, and one built around a
    // change can go on past the new end
    if ((seq >= records[record].burst_next) &&
        ((records[record].burst_next < records[record].end_seq) ||
         (frame_built - records[record].change_cycle < 64)) &&
        (seq <= ((records[record].burst_next > records[record].start) ?
                 records[record].burst_next : records[record].start)) &&
        (records[record].attempts > 0)) begin
      if ((seq < records[record].start) && (frame_built - records[record].change_cycle > 64)) begin
        $fatal(1, "request below progress");
      end
    end else if ((seq == records[record].start) || ((seq == records[record].previous_start) &&
                                                     (frame_built - records[record].change_cycle < 64))) begin
      int attempt;
      attempt = records[record].attempts;
      if (records[record].timed) begin
        if (attempt == 0) begin
          check_elapsed(record, "first request", records[record].open_cycle,
                        records[record].line_wait);
        end else begin
          check_elapsed(record, "retry", records[record].attempt_cycle, backoff_us(
                        records[record].session, attempt - 1));
        end
        if (attempt > c.retry_limit) $fatal(1, "record %0d retried past its limit", record);
        attempts_checked++;
      end
      records[record].attempts = attempt + 1;
      records[record].attempt_cycle = frame_cycle;
    end else if (frame_built - records[record].split_cycle < 64) begin
      // the lower part's request may be built from its bounds before the split
      stale_frames++;
      return;
    end else begin
      $fatal(1, "record %0d request at %0d, burst at %0d, gap [%0d, %0d)", record, seq,
             records[record].burst_next, records[record].start, records[record].end_seq);
    end
    // a request built in the cycles around a change may still use the old bounds
    if ((count != c.max_count) && (seq + count != records[record].end_seq) &&
        (frame_built - records[record].change_cycle > 64)) begin
      $fatal(1, "request %0d+%0d neither full nor reaching the end %0d", seq, count,
             records[record].end_seq);
    end
    records[record].burst_next = seq + count;
    records[record].frames++;
  endfunction

  always @(posedge clk) begin
    if (rst_n && req_tvalid && !frame_started) begin
      frame_started = 1'b1;
      frame_built   = cycle;
    end
    if (!rst_n) begin
      frame_bytes.delete();
      frame_started = 1'b0;
    end else if (req_tvalid && req_tready) begin
      if (frame_bytes.size() == 0) frame_cycle = cycle;
      if (!req_tkeep[0] || ((req_tkeep & (req_tkeep + 1'b1)) != 0))
        $fatal(1, "tkeep not contiguous");
      if (!req_tlast && (req_tkeep != '1)) $fatal(1, "partial beat before the last");
      for (int index = 0; index < REQ_KEEP_W; index++) begin
        if (req_tkeep[index]) frame_bytes.push_back(req_tdata[8*index+:8]);
        else if (req_tdata[8*index+:8] != 0) $fatal(1, "byte outside tkeep not zero");
      end
      if (req_tlast) begin
        check_frame(int'(req_tdest));
        frame_bytes.delete();
        frame_started = 1'b0;
      end
    end
  end

  // held outputs stay unchanged
  logic held_event_valid;
  seq_event_t held_event;
  logic held_req_valid;
  logic [REQ_DATA_W+REQ_KEEP_W+PORT_W:0] held_req;
  always @(posedge clk) begin
    if (rst_n && held_event_valid && (!event_valid || (event_out != held_event))) begin
      $fatal(1, "event changed while waiting");
    end
    if (rst_n && held_req_valid &&
        (!req_tvalid || ({req_tdata, req_tkeep, req_tlast, req_tdest} != held_req))) begin
      $fatal(1, "request beat changed while waiting");
    end
    held_event_valid <= rst_n && event_valid && !event_ready;
    held_event <= event_out;
    held_req_valid <= rst_n && req_tvalid && !req_tready;
    held_req <= {req_tdata, req_tkeep, req_tlast, req_tdest};
  end

  // design events a run must reach, counted from outside the wheel
  longint cascades_l1;
  longint cascades_l2;
  longint split_due_now;
  longint token_waits;
  longint split_cascades;
  longint rounds_resumed;
  longint rounds_joined;
  longint passes_moved;
  longint kick_walk_waits;
  longint reuse_races;
  int picked_stage;
  always @(posedge clk) begin
    if (dut.u_wheel.u_walk.pick) picked_stage <= int'(dut.u_wheel.u_walk.stage_r);
    if (rst_n && dut.u_wheel.u_walk.o_commit && !dut.u_wheel.u_walk.walk_act_r) begin
      if (picked_stage == 2) cascades_l1++;
      if (picked_stage == 1) cascades_l2++;
    end
    if (rst_n && dut.u_wheel.u_update.s2_split && dut.u_wheel.u_update.parent_in_flight)
      split_due_now++;
    if (rst_n && dut.u_wheel.u_update.s2_split && dut.u_wheel.walk_held &&
        !dut.u_wheel.u_walk.walk_act_r &&
        (dut.u_wheel.walk_record == dut.u_wheel.u_update.s2_parent_r))
      split_cascades++;
    if (rst_n && (dut.u_build.state_r == dut.u_build.BUILD_DECIDE) && dut.u_build.defer)
      token_waits++;
    if (rst_n && dut.u_wheel.u_update.resume) rounds_resumed++;
    if (rst_n && dut.u_wheel.u_update.join_round) rounds_joined++;
    if (rst_n && (3'(dut.u_wheel.u_walk.walk_r) == 3'd4) &&
        dut.u_wheel.u_walk.dec_job_r && dut.u_wheel.kick_valid)
      kick_walk_waits++;
    if (rst_n && (dut.u_build.state_r == dut.u_build.BUILD_DECIDE) && dut.u_build.moved &&
        dut.u_build.o_requeue_valid)
      passes_moved++;
    if (rst_n && dut.u_build.take && dut.u_wheel.u_update.s2_close &&
        (dut.u_wheel.u_update.s2_record_r == dut.u_build.i_job))
      reuse_races++;
  end

  // backpressure
  int event_ready_percent;
  int req_ready_percent;
  always @(negedge clk) begin
    event_ready = ($urandom_range(99) < event_ready_percent);
    req_tready  = ($urandom_range(99) < req_ready_percent);
  end

  // open gap count at the port, once the updates have drained
  longint last_update_cycle;
  longint open_gap_checks;
  always @(posedge clk) begin
    if (|upd_valid || (update_queue.size() > 0)) last_update_cycle <= cycle;
    if (rst_n && (update_queue.size() == 0) && (cycle - last_update_cycle > 64) &&
        (cycle % 16 == 0)) begin
      int count;
      count = 0;
      foreach (records[record]) if (records[record].open) count++;
      if (int'(open_gaps) != count) begin
        foreach (records[record]) begin
          if (records[record].open != dut.u_wheel.rec_valid_r[record]) begin
            $display("record %0d model %0d design %0d", record, records[record].open,
                     dut.u_wheel.rec_valid_r[record]);
          end
        end
        $fatal(1, "open gaps %0d, expected %0d", open_gaps, count);
      end
      open_gap_checks++;
    end
  end

  // token buckets, counted over every window of the run
  function automatic void check_tokens(int s);
    longint times[$];
    times = session_frames[s];
    if (sessions[s].token_interval == 0) return;
    for (int first = 0; first < times.size(); first++) begin
      for (int last = first; last < times.size(); last++) begin
        longint allowed;
        // a window of w cycles holds at most w / interval + 1 refills, and the first frame may
        // have waited one more at the port
        allowed = sessions[s].bucket_depth +
            (times[last] - times[first]) / us_to_cycles(sessions[s].token_interval) + 2;
        if (last - first + 1 > allowed) begin
          for (int index = first; index <= last; index++) $write("%0d ", times[index]);
          $display("");
          $fatal(1, "session %0d sent %0d requests in %0d cycles, interval %0d depth %0d", s,
                 last - first + 1, times[last] - times[first], sessions[s].token_interval,
                 sessions[s].bucket_depth);
        end
      end
    end
  endfunction

  task automatic wait_us(int us);
    repeat (us_to_cycles(us)) @(posedge clk);
  endtask

  task automatic wait_quiet(int limit_us);
    int waited;
    waited = 0;
    while (1) begin
      bit busy;
      busy = (update_queue.size() > 0) || (close_delay.size() > 0);
      foreach (records[record]) if (records[record].open) busy = 1'b1;
      if (!busy) break;
      wait_us(1);
      waited++;
      if (waited > limit_us) $fatal(1, "gaps still open after %0d us", limit_us);
    end
    wait_us(2);
  endtask

  task automatic reset_model();
    update_queue.delete();
    close_delay.delete();
    close_record.delete();
    free_records.delete();
    for (int record = 0; record < RECORDS; record++) begin
      records[record].open = 1'b0;
      records[record].final_seen = 1'b0;
      records[record].final_cycle = 0;
      records[record].channel = -1;
      records[record].open_start = 0;
      records[record].open_end = 0;
      records[record].close_cycle = -STALE_GRACE;
      records[record].stale_tag = -1;
      free_records.push_back(record);
    end
    for (int s = 0; s < NUM_SESSIONS; s++) session_frames[s].delete();
  endtask

  longint reads_checked;
  int long_records[$];
  int seed;
  int cases[string];

  task automatic program_all();
    for (int s = 0; s < NUM_SESSIONS; s++) program_session(s);
  endtask

  task automatic default_sessions();
    // timed sessions send without a token limit
    make_session(0, 1'b0, 8, 3, 100, 0, 0, 1'b0);
    make_session(1, 1'b1, 6, 2, 64, 0, 0, 1'b0);
    make_session(2, 1'b0, 16, 4, 1000, 0, 0, 1'b0);
    make_session(3, 1'b1, 4, 1, 50, 0, 0, 1'b1);
    make_session(4, 1'b0, 5, 6, 100, 5, 3, 1'b0);
    make_session(5, 1'b1, 4, 0, 100, 2, 1, 1'b0);
    make_session(6, 1'b0, 10, 2, 200, 0, 0, 1'b0);
    make_session(7, 1'b0, 3, 5, 7, 0, 0, 1'b1);
    for (int s = 8; s < NUM_SESSIONS; s++) begin
      make_session(s, s[0], $urandom_range(2, 12), $urandom_range(0, 4), $urandom_range(1, 300),
                   ($urandom_range(1) == 0) ? 0 : $urandom_range(1, 4), $urandom_range(1, 4), s[1]);
    end
    program_all();
  endtask


  // second engine at the shipped 384 cycles per microsecond, clocked through the power manager's
  // idle counter and a clock gate as at the top level

  localparam int FAST_CYCLES_PER_US = 384;
  localparam int FAST_LAG_LIMIT = 8;
  localparam int FAST_IDLE = 16;

  logic fast_rst_n;
  logic fast_clk;
  logic fast_clk_en;
  logic fast_init_done;
  logic [GAP_UPDATES-1:0] fast_upd_valid;
  gap_update_t [GAP_UPDATES-1:0] fast_upd;
  logic fast_event_valid;
  seq_event_t fast_event;
  logic fast_req_tvalid;
  logic [REQ_DATA_W-1:0] fast_req_tdata;
  logic [REQ_KEEP_W-1:0] fast_req_tkeep;
  logic fast_req_tlast;
  logic [PORT_W-1:0] fast_req_tdest;
  logic fast_reg_valid;
  logic fast_reg_ready;
  logic fast_reg_write;
  logic [12:0] fast_reg_addr;
  logic [31:0] fast_reg_wdata;
  logic fast_reg_rvalid;
  logic [31:0] fast_reg_rdata;
  logic [31:0] fast_now_us;
  logic fast_step;
  logic fast_long_stop;
  logic fast_busy;
  logic fast_stall;

  dfh_rcv_time #(
      .CYCLES_PER_US(FAST_CYCLES_PER_US)
  ) fast_time (
      .i_clk          (clk),
      .i_rst_n        (fast_rst_n),
      .i_engine_clk_en(fast_clk_en),
      .o_now_us       (fast_now_us),
      .o_step         (fast_step),
      .o_long_stop    (fast_long_stop)
  );

  // the power manager's rule: a request opens the clock in its own cycle, and FAST_IDLE cycles
  // without request or busy stop it
  int   fast_idle_count;
  logic fast_gated_r;
  logic fast_active;

  assign fast_active = (fast_upd_valid != '0) || fast_reg_valid || fast_busy;
  assign fast_clk_en = !fast_gated_r || fast_active;

  always @(posedge clk) begin
    if (!fast_rst_n) begin
      fast_idle_count <= 0;
      fast_gated_r <= 1'b0;
    end else begin
      fast_idle_count <= fast_active ? 0 : ((fast_idle_count < FAST_IDLE) ? fast_idle_count + 1 :
                                            fast_idle_count);
      fast_gated_r <= !fast_active && (fast_idle_count + 1 >= FAST_IDLE);
    end
  end

  dfh_clk_gate fast_gate (
      .i_clk      (clk),
      .i_enable   (fast_clk_en),
      .i_test_mode(1'b0),
      .o_clk      (fast_clk)
  );

  dfh_rcv #(
      .LAG_LIMIT(FAST_LAG_LIMIT)
  ) fast (
      .i_clk        (fast_clk),
      .i_rst_n      (fast_rst_n),
      .o_init_done  (fast_init_done),
      .i_now_us     (fast_now_us),
      .i_step       (fast_step),
      .i_long_stop  (fast_long_stop),
      .i_upd_valid  (fast_upd_valid),
      .i_upd        (fast_upd),
      .o_event_valid(fast_event_valid),
      .i_event_ready(1'b1),
      .o_event      (fast_event),
      .o_req_tvalid (fast_req_tvalid),
      .i_req_tready (1'b1),
      .o_req_tdata  (fast_req_tdata),
      .o_req_tkeep  (fast_req_tkeep),
      .o_req_tlast  (fast_req_tlast),
      .o_req_tdest  (fast_req_tdest),
      .i_reg_valid  (fast_reg_valid),
      .o_reg_ready  (fast_reg_ready),
      .i_reg_write  (fast_reg_write),
      .i_reg_addr   (fast_reg_addr),
      .i_reg_wdata  (fast_reg_wdata),
      .o_reg_rvalid (fast_reg_rvalid),
      .o_reg_rdata  (fast_reg_rdata),
      .o_stall      (fast_stall),
      .o_busy       (fast_busy)
  );

  // what the fast engine sends, timed in microseconds of its own time base
  typedef struct {
    bit open;
    int tag;
    expire_reason_e first_reason;
    longint first_us;
    expire_reason_e reason;
    longint event_us;
    int events;
  } fast_record_t;

  fast_record_t fast_records[RECORDS];
  int fast_free[$];
  longint fast_frames[$];
  longint fast_events;
  longint fast_gated_cycles;
  bit fast_done;

  always @(posedge clk) begin
    if (fast_rst_n && !fast_clk_en) fast_gated_cycles++;
    if (fast_rst_n && fast_event_valid) begin
      int record;
      record = int'(fast_event.gap_record);
      if (fast_event.kind != EVENT_TIMER)
        $fatal(1, "fast engine: event of kind %0d", fast_event.kind);
      if (fast_records[record].open && (int'(fast_event.arg[7:0]) == fast_records[record].tag)) begin
        if (fast_records[record].events == 0) begin
          fast_records[record].first_reason = expire_reason_e'(fast_event.arg[9:8]);
          fast_records[record].first_us = longint'(fast_now_us);
        end
        fast_records[record].reason   = expire_reason_e'(fast_event.arg[9:8]);
        fast_records[record].event_us = longint'(fast_now_us);
        fast_records[record].events++;
      end
      fast_events++;
    end
    if (fast_rst_n && fast_req_tvalid && fast_req_tlast)
      fast_frames.push_back(longint'(fast_now_us));
  end

  function automatic gap_update_t fast_update(gap_update_e op, int record, recovery_mode_e mode,
                                              int session, int line_wait, int bound);
    gap_update_t update;
    update = '0;
    update.op = op;
    update.record = GAP_REC_W'(record);
    update.channel = CHANNEL_W'(record);
    update.tag = TAG_W'(fast_records[record].tag);
    update.start = 64'(1000 * record);
    update.end_seq = 64'(1000 * record + 100);
    update.cfg.recovery_mode = mode;
    update.cfg.recovery_session = SESSION_W'(session);
    update.cfg.line_wait_us = 24'(line_wait);
    update.cfg.gap_bound_us = 24'(bound);
    update.cfg.enable = 1'b1;
    return update;
  endfunction

  // one decision of up to four updates in one cycle, and as many cycles before the next
  task automatic fast_decide(gap_update_t updates[$]);
    @(negedge clk);
    for (int lane = 0; lane < GAP_UPDATES; lane++) begin
      fast_upd_valid[lane] = (lane < updates.size());
      fast_upd[lane] = (lane < updates.size()) ? updates[lane] : '0;
    end
    @(negedge clk);
    fast_upd_valid = '0;
    repeat (updates.size() - 1) @(negedge clk);
  endtask

  function automatic gap_update_t fast_open(int record, recovery_mode_e mode, int session,
                                            int line_wait, int bound);
    fast_records[record].open = 1'b1;
    fast_records[record].tag = (fast_records[record].tag + 1) % 256;
    fast_records[record].events = 0;
    return fast_update(GUPD_OPEN, record, mode, session, line_wait, bound);
  endfunction

  function automatic gap_update_t fast_close(int record);
    fast_records[record].open = 1'b0;
    fast_free.push_back(record);
    return fast_update(GUPD_CLOSE, record, RECOVERY_MARK_LOST, 0, 0, 0);
  endfunction

  task automatic fast_reg_write_word(int addr, logic [31:0] data);
    @(negedge clk);
    fast_reg_valid = 1'b1;
    fast_reg_write = 1'b1;
    fast_reg_addr  = 13'(addr);
    fast_reg_wdata = data;
    do @(posedge clk); while (!fast_reg_ready);
    @(negedge clk);
    fast_reg_valid = 1'b0;
  endtask

  task automatic fast_wait_us(int us);
    repeat (us * FAST_CYCLES_PER_US) @(posedge clk);
  endtask

  // the first and last event of a record within the interface's timer tolerance
  function automatic void fast_check(int record, longint wait_us, longint bound_us);
    if ((fast_records[record].events != 2) || (fast_records[record].first_reason != EXPIRE_LINE_WAIT) ||
        (fast_records[record].reason != EXPIRE_BOUND)) begin
      $fatal(1, "fast engine: record %0d has %0d expiries, not its line wait and bound", record,
             fast_records[record].events);
    end
    if ((fast_records[record].first_us < wait_us - 1) ||
        (fast_records[record].first_us > wait_us + FAST_LAG_LIMIT) ||
        (fast_records[record].event_us < bound_us - 1) ||
        (fast_records[record].event_us > bound_us + FAST_LAG_LIMIT)) begin
      $fatal(1, "fast engine: record %0d expired at %0d and %0d us, nominal %0d and %0d us", record,
             fast_records[record].first_us, fast_records[record].event_us, wait_us, bound_us);
    end
  endfunction

  // the long stop rises once the low time bits have wrapped twice while the engine is stopped
  initial begin
    lap_engine_clk_en = 1'b1;
    lap_done = 1'b0;
    wait (rst_n);
    for (int round = 0; round < 3; round++) begin
      longint stopped_at;
      repeat ($urandom_range(1, 40)) @(posedge clk);
      #0.1;
      if (lap_long_stop) $fatal(1, "long stop while the engine runs");
      @(negedge clk);
      lap_engine_clk_en = 1'b0;
      stopped_at = longint'(lap_now_us);
      for (int waited = 0; waited < 4 * LAP_CYCLES_PER_US * (1 << LAP_BIT); waited++) begin
        longint laps;
        @(posedge clk);
        #0.1;
        laps = (longint'(lap_now_us) >> LAP_BIT) - (stopped_at >> LAP_BIT);
        if (lap_long_stop != (laps >= 2)) begin
          $fatal(1, "long stop %0d after %0d laps of the stopped engine", lap_long_stop, laps);
        end
      end
      @(negedge clk);
      lap_engine_clk_en = 1'b1;
      @(posedge clk);
      #0.1;
      if (lap_long_stop) $fatal(1, "long stop held after the engine restarted");
    end
    lap_done = 1'b1;
  end

  initial begin
    fast_rst_n = 1'b0;
    fast_upd_valid = '0;
    fast_upd = '0;
    fast_reg_valid = 1'b0;
    fast_reg_write = 1'b0;
    fast_reg_addr = '0;
    fast_reg_wdata = '0;
    fast_events = 0;
    fast_gated_cycles = 0;
    fast_done = 1'b0;
    for (int record = 0; record < RECORDS; record++) begin
      fast_records[record] = '{
          open: 1'b0,
          tag: record,
          first_reason: EXPIRE_BOUND,
          first_us: 0,
          reason: EXPIRE_BOUND,
          event_us: 0,
          events: 0
      };
      fast_free.push_back(record);
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    fast_rst_n = 1'b1;
    wait (fast_init_done);

    // every record on one deadline at a level-1 boundary, cascaded and expired in one walk
    begin
      longint boundary;
      gap_update_t updates[$];
      @(posedge clk iff fast_step);
      boundary = ((longint'(fast_now_us) >> dfh_rcv_pkg::SLOT_W) + 2) << dfh_rcv_pkg::SLOT_W;
      for (int first = 0; first < RECORDS; first += GAP_UPDATES) begin
        updates.delete();
        for (int lane = 0; lane < GAP_UPDATES; lane++) begin
          void'(fast_free.pop_front());
          updates.push_back(fast_open(
                            first + lane,
                            RECOVERY_MARK_LOST,
                            0,
                            int'(boundary) - int'(fast_now_us),
                            int'(boundary) - int'(fast_now_us) + 100
                            ));
        end
        fast_decide(updates);
      end
      while (longint'(fast_now_us) < boundary + 100 + 2 * FAST_LAG_LIMIT) @(posedge clk);
      for (int record = 0; record < RECORDS; record++) fast_check(record, boundary, boundary + 100);
      for (int first = 0; first < RECORDS; first += GAP_UPDATES) begin
        updates.delete();
        for (int lane = 0; lane < GAP_UPDATES; lane++) updates.push_back(fast_close(first + lane));
        fast_decide(updates);
      end
      cases["one_deadline_256"]++;
    end

    // Every channel receives each group of eight in the order n+7, n+1, n+3, n+5, n, n+2, n+4,
    // n+6: an open, three splits with a change each, and four closes, 11 updates per 8 packets.
    // Decisions come at 0.775 a cycle and reach the engine STALL_DELAY cycles after their issue,
    // which the stall holds back.
    begin
      localparam int STALL_DELAY = 20;
      localparam int GROUPS = 32;
      int group_records[GROUPS][4];
      int group_step[GROUPS];
      bit issued[$];
      int peak;
      for (int group = 0; group < GROUPS; group++) group_step[group] = -1;
      for (int delay = 0; delay < STALL_DELAY; delay++) issued.push_back(1'b1);
      peak = 0;
      for (int cycle_index = 0; cycle_index < 40000; cycle_index++) begin
        gap_update_t updates[$];
        int group;
        bit decide;
        updates.delete();
        decide = issued.pop_front() && ($urandom_range(999) < 775);
        if (decide) begin
          group = $urandom_range(GROUPS - 1);
          if ((group_step[group] < 0) && (fast_free.size() >= 4)) begin
            for (int index = 0; index < 4; index++)
            group_records[group][index] = fast_free.pop_front();
            group_step[group] = 0;
          end
          case (group_step[group])
            0: updates.push_back(fast_open(group_records[group][0], RECOVERY_MARK_LOST, 0, 30, 60));
            1, 2, 3: begin
              updates.push_back(fast_update(
                                GUPD_CHANGE,
                                group_records[group][group_step[group]-1],
                                RECOVERY_MARK_LOST,
                                0,
                                30,
                                60
                                ));
              updates.push_back(
                  fast_open(group_records[group][group_step[group]], RECOVERY_MARK_LOST, 0, 30, 60
                  ));
              updates[1].op = GUPD_SPLIT;
              updates[1].parent = GAP_REC_W'(group_records[group][group_step[group]-1]);
            end
            4, 5, 6, 7: updates.push_back(fast_close(group_records[group][group_step[group]-4]));
            default: ;
          endcase
          if (group_step[group] >= 0) begin
            group_step[group] = (group_step[group] == 7) ? -1 : group_step[group] + 1;
          end
        end
        @(negedge clk);
        for (int lane = 0; lane < GAP_UPDATES; lane++) begin
          fast_upd_valid[lane] = (lane < updates.size());
          fast_upd[lane] = (lane < updates.size()) ? updates[lane] : '0;
        end
        issued.push_back(!fast_stall);
        if (int'(fast.u_intake.count_r) > peak) peak = int'(fast.u_intake.count_r);
      end
      @(negedge clk);
      fast_upd_valid = '0;
      for (int group = 0; group < GROUPS; group++) begin
        int done;
        done = group_step[group];
        if (done < 0) continue;
        for (int index = 0; index < 4; index++) begin
          if ((index < done) && (index >= done - 4)) begin
            gap_update_t updates[$];
            updates.delete();
            updates.push_back(fast_close(group_records[group][index]));
            fast_decide(updates);
          end else if (index >= done) begin
            fast_free.push_back(group_records[group][index]);
          end
        end
      end
      $display("split reordering: update queue peak %0d of %0d", peak, dfh_rcv_pkg::UPDATE_DEPTH);
      cases["split_reorder"]++;
    end

    // stopped with no gap open, whatever the ticks and token buckets do
    begin
      longint gated_before;
      fast_reg_write_word('h20 * 1 + 4 * 0, 32'h1 | (32'd1 << 8));
      fast_reg_write_word('h20 * 1 + 4 * 3, 32'd1);
      fast_reg_write_word('h20 * 1 + 4 * 4, 32'd4 | (32'd50 << 8));
      fast_reg_write_word('h20 * 1 + 4 * 5, 32'd10 | (32'd3 << 16));
      repeat (4 * FAST_IDLE) @(posedge clk);
      if (fast_clk_en) $fatal(1, "fast engine: clocked with no gap open");
      gated_before = fast_gated_cycles;
      fast_wait_us(200);
      if (fast_gated_cycles - gated_before != 200 * FAST_CYCLES_PER_US) begin
        $fatal(1, "fast engine: clocked for %0d of %0d cycles with no gap open",
               200 * FAST_CYCLES_PER_US - (fast_gated_cycles - gated_before),
               200 * FAST_CYCLES_PER_US);
      end
      cases["gated_idle"]++;
    end

    // a gap opened in the first cycle after the stop, and tokens gained while stopped
    begin
      gap_update_t updates[$];
      longint opened;
      int timed;
      int limited;
      timed   = fast_free.pop_front();
      limited = fast_free.pop_front();
      updates.push_back(fast_open(timed, RECOVERY_MARK_LOST, 0, 20, 60));
      updates.push_back(fast_open(limited, RECOVERY_RETRANS, 1, 5, 400));
      @(negedge clk);
      if (fast_clk_en) $fatal(1, "fast engine: clocked before the gap opens");
      opened = longint'(fast_now_us);
      fast_frames.delete();
      for (int lane = 0; lane < GAP_UPDATES; lane++) begin
        fast_upd_valid[lane] = (lane < updates.size());
        fast_upd[lane] = (lane < updates.size()) ? updates[lane] : '0;
      end
      #0.1;
      if (!fast_clk_en) $fatal(1, "fast engine: a gap update did not start the clock");
      @(negedge clk);
      fast_upd_valid = '0;
      while (longint'(fast_now_us) < opened + 60 + 2 * FAST_LAG_LIMIT) @(posedge clk);
      fast_check(timed, opened + 20, opened + 60);
      // the three tokens gained while stopped go at once, the next one interval after the first
      if ((fast_frames.size() < 4) || (fast_frames[0] < opened + 5 - 1) ||
          (fast_frames[0] > opened + 5 + FAST_LAG_LIMIT) || (fast_frames[2] - fast_frames[0] > 1) ||
          (fast_frames[3] - fast_frames[0] < 10 - 1) || (fast_frames[3] - fast_frames[0] > 10 + 1)) begin
        foreach (fast_frames[index]) $write("%0d ", fast_frames[index]);
        $display("");
        $fatal(1, "fast engine: request times do not follow a full bucket, opened at %0d", opened);
      end
      updates.delete();
      updates.push_back(fast_close(timed));
      updates.push_back(fast_close(limited));
      fast_decide(updates);
      cases["wake_open"]++;
      cases["tokens_while_stopped"]++;
    end

    repeat (4 * FAST_IDLE) @(posedge clk);
    if (fast_clk_en) $fatal(1, "fast engine: clocked after the last gap closed");
    fast_done = 1'b1;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    reg_valid = 1'b0;
    reg_write = 1'b0;
    reg_addr = '0;
    reg_wdata = '0;
    event_ready_percent = 100;
    req_ready_percent = 100;
    events_checked = 0;
    stale_events = 0;
    bound_events = 0;
    line_wait_events = 0;
    retry_limit_events = 0;
    snapshot_wait_events = 0;
    frames_checked = 0;
    attempts_checked = 0;
    stale_frames = 0;
    reads_checked = 0;
    cascades_l1 = 0;
    cascades_l2 = 0;
    split_due_now = 0;
    token_waits = 0;
    split_cascades = 0;
    rounds_resumed = 0;
    rounds_joined = 0;
    passes_moved = 0;
    reuse_races = 0;
    open_gap_checks = 0;
    last_update_cycle = 0;
    split_frames = 0;
    for (int record = 0; record < RECORDS; record++) next_tag[record] = $urandom_range(255);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      channel_ids[channel] = {$urandom, $urandom, $urandom, $urandom};
    end
    reset_model();
    repeat (5) @(posedge clk);

    // a register access waits from the first cycle after reset
    @(negedge clk);
    rst_n = 1'b1;
    reg_valid = 1'b1;
    reg_write = 1'b0;
    reg_addr = 13'h1004;
    @(posedge clk);
    begin
      int waited;
      waited = 0;
      while (!reg_ready) begin
        @(posedge clk);
        waited++;
        if (waited > 64) $fatal(1, "first register access not taken");
      end
      @(negedge clk);
      reg_valid = 1'b0;
      while (!reg_rvalid) @(posedge clk);
      #0.1;
      if (reg_rdata != 0) $fatal(1, "template not cleared after reset");
      cases["first_access"]++;
    end

    // every session and template word reads back what was written, reserved bits as zero
    for (int step = 0; step < 300; step++) begin
      int s;
      int word;
      logic [31:0] value;
      s = $urandom_range(NUM_SESSIONS - 1);
      value = $urandom;
      if ($urandom_range(1) == 0) begin
        logic [31:0] mask[8] = '{
            32'h3F07_7F07,
            32'h033F_033F,
            32'h0000_1F3F,
            32'hFFFF_FFFF,
            32'hFFFF_FFFF,
            32'h00FF_FFFF,
            32'h0,
            32'h0
        };
        word = $urandom_range(7);
        reg_write_word('h20 * s + 4 * word, value);
        reg_check('h20 * s + 4 * word, value & mask[word]);
      end else begin
        word = $urandom_range(15);
        reg_write_word('h1000 + 'h40 * s + 4 * word, value);
        reg_check('h1000 + 'h40 * s + 4 * word, value);
      end
    end
    reg_check('h0400, 32'h0);
    reg_check('h1800, 32'h0);
    default_sessions();
    // the first offset past the sessions belongs to no session
    reg_write_word('h0200, 32'hFFFF_FFFF);
    reg_check('h0200, 32'h0);
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      for (int word = 0; word < 6; word++) reg_check('h20 * s + 4 * word, session_word(s, word));
    end

    // The upper part of a split whose lower part has built its last request starts with nothing
    // to ask for, and a raised end of it is requested at once from the old end. Its record may
    // never have been used, or may come from a gap far away. Session 12 has no token to give,
    // so its gaps keep a request pass in the builder.
    make_session(10, 1'b0, 10, 0, 5, 0, 0, 1'b0);
    make_session(11, 1'b0, 30, 0, 64, 0, 0, 1'b0);
    make_session(12, 1'b0, 30, 2, 64, 60_000, 1, 1'b0);
    make_session(13, 1'b0, 30, 2, 64, 0, 0, 1'b0);
    program_session(10);
    program_session(11);
    program_session(12);
    program_session(13);
    begin
      int parent;
      int upper;
      int middle;
      int far;
      int attempts;
      longint base;

      // a record never used before
      requested.delete();
      parent = open_gap(450, 101, 140, 13, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[parent].frames == 0) @(posedge clk);
      wait_us(1);
      upper = split_gap(parent, 120, 121);
      wait_us(5);
      attempts = records[upper].attempts;
      change_gap(upper, 121, 141);
      wait_us(3);
      check_covered(450, 101, 141, "raised end of a new record");
      if (records[upper].attempts != attempts) $fatal(1, "raised end requested from the start");
      close_gap(parent);
      close_gap(upper);

      // a record that served a gap near 1,000,000
      far = open_gap(451, 1_000_000, 1_000_002, 13, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[far].frames == 0) @(posedge clk);
      wait_us(1);
      close_gap(far);
      requested.delete();
      parent = open_gap(450, 201, 240, 13, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[parent].frames == 0) @(posedge clk);
      wait_us(1);
      take_next(far);
      upper = split_gap(parent, 220, 221);
      wait_us(5);
      attempts = records[upper].attempts;
      change_gap(upper, 221, 241);
      wait_us(3);
      check_covered(450, 201, 241, "raised end of a reused record");
      if (records[upper].attempts != attempts) $fatal(1, "raised end requested from the start");
      close_gap(parent);
      close_gap(upper);

      // without retries the raised end is asked for before the retry limit
      far = open_gap(451, 1_000_100, 1_000_102, 11, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[far].frames == 0) @(posedge clk);
      wait_us(1);
      close_gap(far);
      requested.delete();
      parent = open_gap(450, 301, 340, 11, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[parent].frames == 0) @(posedge clk);
      wait_us(1);
      take_next(far);
      upper = split_gap(parent, 320, 321);
      wait_us(5);
      change_gap(upper, 321, 341);
      while (!records[parent].final_seen || !records[upper].final_seen) @(posedge clk);
      check_covered(450, 301, 341, "raised end without retries");
      wait_quiet(100);

      // replies that raise the start, split and raise the upper start ask for nothing, although
      // the upper record last served a gap that ended inside the new one
      far = open_gap(452, 1140, 1143, 13, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[far].frames == 0) @(posedge clk);
      wait_us(1);
      close_gap(far);
      parent = open_gap(450, 1128, 1144, 13, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[parent].frames == 0) @(posedge clk);
      wait_us(1);
      change_gap(parent, 1129, 1144);
      wait_us(1);
      take_next(far);
      upper = split_gap(parent, 1130, 1131);
      wait_us(3);
      change_gap(upper, 1132, 1144);
      wait_us(10);
      if ((records[parent].frames != 1) || (records[upper].frames != 0)) begin
        $fatal(1, "requests after replies to a whole gap");
      end
      close_gap(parent);
      close_gap(upper);

      // two splits in a row, the second of the new upper part into a reused record
      far = open_gap(451, 1_000_200, 1_000_202, 13, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[far].frames == 0) @(posedge clk);
      wait_us(1);
      close_gap(far);
      requested.delete();
      parent = open_gap(450, 401, 440, 13, RECOVERY_RETRANS, 1, 300, 1'b0);
      while (records[parent].frames == 0) @(posedge clk);
      wait_us(1);
      middle = split_gap(parent, 410, 411);
      take_next(far);
      upper = split_gap(middle, 420, 421);
      wait_us(3);
      attempts = records[upper].attempts;
      change_gap(upper, 421, 441);
      wait_us(3);
      check_covered(450, 401, 441, "raised end after two splits");
      if (records[upper].attempts != attempts) $fatal(1, "raised end requested from the start");
      close_gap(parent);
      close_gap(middle);
      close_gap(upper);

      // a split at every cycle around the lower part's only request, into the record of the
      // previous round, whose cursor lies above the new gap
      far = -1;
      for (int lead = 0; lead < 32; lead++) begin
        logic [31:0] deadline;
        base = 7_000_000 - 1000 * lead;
        requested.delete();
        parent = open_gap(453, base, base + 30, 13, RECOVERY_RETRANS, 2, 400, 1'b0);
        repeat (16) @(posedge clk);
        deadline = dut.u_wheel.shadow_r[parent].timer.deadline;
        while (now_us != deadline) @(posedge clk);
        repeat (lead) @(posedge clk);
        if (far >= 0) take_next(far);
        upper = split_gap(parent, base + 12, base + 14);
        while (dut.u_wheel.rec_want_r[parent] || dut.u_wheel.rec_want_r[upper] ||
               (records[parent].frames == 0)) begin
          @(posedge clk);
        end
        // a request of the lower part can be built before the split and seen after it
        if (records[upper].attempts < records[parent].attempts) begin
          records[upper].attempts = records[parent].attempts;
        end
        wait_us(1);
        change_gap(upper, base + 14, base + 31);
        wait_us(3);
        check_covered(453, base, base + 12, "lower part of a split around its request");
        check_covered(453, base + 14, base + 31, "upper part of a split around its request");
        close_gap(parent);
        close_gap(upper);
        far = parent;
      end

      // A record closes in the cycle in which the builder takes its pass, and takes on the upper
      // part of a split whose end is raised, before the pass ends.
      for (int lead = 0; lead < 10; lead++) begin
        base = 8_000_000 + 1000 * lead;
        requested.delete();
        parent = open_gap(454, base, base + 30, 13, RECOVERY_RETRANS, 1, 400, 1'b0);
        far = open_gap(
            455,
            9_000_000 + 1000 * lead,
            9_000_020 + 1000 * lead,
            12,
            RECOVERY_RETRANS,
            1,
            400,
            1'b0
        );
        while ((records[parent].frames == 0) || dut.u_wheel.rec_want_r[parent]) @(posedge clk);
        while (!(dut.u_build.take && (int'(dut.u_build.i_job) == far))) @(posedge clk);
        repeat (lead) @(posedge clk);
        close_gap(far);
        take_next(far);
        upper = split_gap(parent, base + 10, base + 11);
        attempts = records[upper].attempts;
        change_gap(upper, base + 11, base + 31);
        wait_us(3);
        check_covered(454, base, base + 31, "raised end of a record taken during a pass");
        if (records[upper].attempts != attempts) $fatal(1, "raised end requested from the start");
        close_gap(parent);
        close_gap(upper);
      end
      wait_quiet(100);
      if (reuse_races == 0) $fatal(1, "no record closed in the cycle of its pass");

      // A split that reaches the engine well after the change that lowers its parent's end, at
      // every cycle of the start of the parent's round of five-sequence requests. Without
      // retries the upper part must still be requested.
      for (int lead = 0; lead < 24; lead++) begin
        logic [31:0] deadline;
        base = 3_000_000 + 1000 * lead;
        requested.delete();
        parent = open_gap(456, base, base + 30, 10, RECOVERY_RETRANS, 2, 300, 1'b0);
        repeat (16) @(posedge clk);
        deadline = dut.u_wheel.shadow_r[parent].timer.deadline;
        while (now_us != deadline) @(posedge clk);
        repeat (lead) @(posedge clk);
        change_gap(parent, base, base + 12);
        repeat (100) @(posedge clk);
        upper = split_upper(parent, base + 14, base + 30);
        while (!records[parent].final_seen || !records[upper].final_seen) @(posedge clk);
        check_covered(456, base, base + 12, "lower part of a late split");
        check_covered(456, base + 14, base + 30, "upper part of a late split");
        wait_quiet(100);
      end
    end
    // the token checks count frames under the session settings from here on
    default_sessions();
    for (int s = 0; s < NUM_SESSIONS; s++) session_frames[s].delete();
    cases["split_cursor"]++;

    // many deadlines in one slot, half closed at the line wait, the rest at the bound
    for (int index = 0; index < 96; index++) begin
      void'(open_gap(index, 1000 * index, 1000 * index + 10, 8 + index % 8, RECOVERY_MARK_LOST, 20,
                     300, 1'b1));
    end
    wait_quiet(400);
    if ((line_wait_events < 96) || (bound_events < 20)) $fatal(1, "slot case expiries missing");
    cases["one_slot"]++;

    // cancellation: gaps closed before their line wait never expire
    event_ready_percent = 60;
    for (int index = 0; index < 120; index++) begin
      int record;
      record = open_gap(
          index,
          50 * index,
          50 * index + 5,
          index % 8,
          (index % 3 == 0) ? RECOVERY_RETRANS : RECOVERY_MARK_LOST,
          30,
          200,
          (index % 3 != 0)
      );
    end
    wait_us(10);
    for (int record = 0; record < RECORDS; record++) begin
      if (records[record].open && (record % 2 == 0)) close_gap(record);
    end
    wait_us(5);
    for (int record = 0; record < RECORDS; record++) begin
      if (records[record].open && (record % 3 == 0)) close_gap(record);
    end
    wait_quiet(400);
    cases["cancel"]++;

    // retransmission timing and the retry limit, backpressure on both outputs
    req_ready_percent = 70;
    begin
      int earlier;
      earlier = retry_limit_events;
      for (int index = 0; index < 12; index++) begin
        void'(open_gap(
            200 + index,
            5000 + 1000 * index,
            5000 + 1000 * index + 30 + 40 * index,
            (index % 3 == 0) ? 0 : ((index % 3 == 1) ? 2 : 6),
            RECOVERY_RETRANS,
            10,
            3000,
            1'b1
        ));
        wait_us(3);
      end
      wait_quiet(2500);
      if (retry_limit_events - earlier < 12) $fatal(1, "retry limits missing");
    end
    cases["retry_limit"]++;

    // a split inherits the lower part's age, retry count and backoff
    begin
      int parent;
      int upper;
      longint parent_limit;
      parent = open_gap(300, 10_000, 10_400, 2, RECOVERY_RETRANS, 10, 3000, 1'b1);
      while (records[parent].attempts < 2) @(posedge clk);
      wait_us(4);
      upper = split_gap(parent, 10_100, 10_250);
      while (!records[parent].final_seen || !records[upper].final_seen) @(posedge clk);
      if (records[upper].attempts != sessions[2].retry_limit + 1) begin
        $fatal(1, "upper part counted %0d attempts", records[upper].attempts);
      end
      parent_limit = records[parent].retry_limit_cycle;
      if ((records[upper].retry_limit_cycle - parent_limit > us_to_cycles(
              LATE_US
          )) || (parent_limit - records[upper].retry_limit_cycle > us_to_cycles(
              LATE_US
          ))) begin
        $fatal(1, "upper part reached its retry limit apart from the lower part");
      end

      // the bound is inherited too
      parent = open_gap(301, 20_000, 20_100, 8, RECOVERY_MARK_LOST, 10, 300, 1'b1);
      records[parent].close_on_line_wait = 1'b0;
      wait_us(100);
      upper = split_gap(parent, 20_030, 20_060);
      records[upper].close_on_line_wait = 1'b0;
      wait_quiet(600);

      // splits that meet the lower part's expiry, placed by the wheel's own clock
      // the split reaches the wheel from a few cycles before the deadline to several after it
      for (int lead = 0; lead < 16; lead++) begin
        longint deadline;
        parent = open_gap(
            302 + lead,
            30_000 + 1000 * lead,
            30_000 + 1000 * lead + 100,
            8,
            RECOVERY_MARK_LOST,
            10,
            300,
            1'b1
        );
        records[parent].close_on_line_wait = 1'b0;
        repeat (16) @(posedge clk);
        deadline = dut.u_wheel.shadow_r[parent].timer.deadline;
        while (now_us != deadline - 1) @(posedge clk);
        repeat (CYCLES_PER_US - 6 + lead) @(posedge clk);
        upper = split_gap(parent, 30_000 + 1000 * lead + 40, 30_000 + 1000 * lead + 60);
        records[upper].close_on_line_wait = 1'b0;
        wait_us(20);
      end
      wait_quiet(600);
      if (split_due_now == 0) $fatal(1, "no split met an expiry in flight");

      // splits that meet a cascade of the lower part, whose line wait the upper part keeps
      for (int lead = 0; lead < 12; lead++) begin
        longint deadline;
        parent = open_gap(
            460 + lead,
            70_000 + 1000 * lead,
            70_000 + 1000 * lead + 100,
            2,
            RECOVERY_RETRANS,
            600,
            3000,
            1'b1
        );
        repeat (16) @(posedge clk);
        deadline = dut.u_wheel.shadow_r[parent].timer.deadline;
        while (now_us != (deadline & ~longint'(255)) - 1) @(posedge clk);
        repeat (CYCLES_PER_US - 8 + lead) @(posedge clk);
        upper = split_gap(parent, 70_000 + 1000 * lead + 40, 70_000 + 1000 * lead + 60);
      end
      wait_quiet(4000);
      if (split_cascades == 0) $fatal(1, "no split met a cascade");
    end
    cases["split"]++;

    // Parts added to a gap while its round waits for the request port, or after the round ended,
    // are requested before the retry limit. Sessions 14 and 15 allow no retry.
    make_session(14, 1'b0, 60, 0, 3, 0, 0, 1'b0);
    make_session(15, 1'b0, 60, 0, 2, 0, 0, 1'b0);
    program_session(14);
    program_session(15);
    req_ready_percent = 0;
    begin
      int parent;
      int upper;
      int record;
      int gaps[4];

      // a split after the line wait, with the first request held at the port
      requested.delete();
      parent = open_gap(440, 5_000_101, 5_000_140, 14, RECOVERY_RETRANS, 2, 300, 1'b0);
      wait_us(5);
      upper = split_gap(parent, 5_000_120, 5_000_121);
      wait_us(6);
      req_ready_percent = 100;
      while (!records[parent].final_seen || !records[upper].final_seen) @(posedge clk);
      check_covered(440, 5_000_101, 5_000_120, "lower part of a split");
      check_covered(440, 5_000_121, 5_000_140, "upper part of a split");
      wait_quiet(100);

      // four gaps, and the last one takes in a fifth after the requests are built
      requested.delete();
      req_ready_percent = 0;
      for (int index = 0; index < 4; index++) begin
        gaps[index] = open_gap(441, 5_100_101 + 2 * index, 5_100_102 + 2 * index, 15,
                               RECOVERY_RETRANS, 3, 400, 1'b0);
      end
      wait_us(8);
      change_gap(gaps[3], 5_100_107, 5_100_112);
      wait_us(4);
      req_ready_percent = 100;
      foreach (gaps[index]) while (!records[gaps[index]].final_seen) @(posedge clk);
      for (int index = 0; index < 3; index++) begin
        check_covered(441, 5_100_101 + 2 * index, 5_100_102 + 2 * index, "merge neighbour");
      end
      check_covered(441, 5_100_107, 5_100_112, "merged gap");
      wait_quiet(100);

      // a gap whose end rises after its only request is built
      requested.delete();
      req_ready_percent = 0;
      record = open_gap(442, 5_200_101, 5_200_102, 15, RECOVERY_RETRANS, 3, 400, 1'b0);
      wait_us(8);
      change_gap(record, 5_200_101, 5_200_106);
      wait_us(4);
      req_ready_percent = 100;
      while (!records[record].final_seen) @(posedge clk);
      check_covered(442, 5_200_101, 5_200_106, "raised end");
      wait_quiet(100);

      // a raised end and a split at every point of the round, with the port ready
      for (int lead = 0; lead < 24; lead++) begin
        longint base;
        longint deadline;
        base = 5_300_000 + 1000 * lead;
        requested.delete();
        record = open_gap(443, base, base + 7, 15, RECOVERY_RETRANS, 3, 400, 1'b0);
        repeat (16) @(posedge clk);
        deadline = dut.u_wheel.shadow_r[record].timer.deadline;
        while (now_us != deadline) @(posedge clk);
        repeat (3 * lead) @(posedge clk);
        change_gap(record, base, base + 13);
        while (!records[record].final_seen) @(posedge clk);
        check_covered(443, base, base + 13, "raised end in the round");

        base = 5_400_000 + 1000 * lead;
        requested.delete();
        parent = open_gap(444, base, base + 30, 14, RECOVERY_RETRANS, 3, 400, 1'b0);
        repeat (16) @(posedge clk);
        deadline = dut.u_wheel.shadow_r[parent].timer.deadline;
        while (now_us != deadline) @(posedge clk);
        repeat (6 * lead) @(posedge clk);
        upper = split_gap(parent, base + 12, base + 14);
        while (!records[parent].final_seen || !records[upper].final_seen) @(posedge clk);
        check_covered(444, base, base + 12, "lower part of a split in the round");
        check_covered(444, base + 14, base + 30, "upper part of a split in the round");
        wait_quiet(100);
      end
    end
    req_ready_percent = 70;
    cases["added_parts"]++;

    // a wide gap in requests of the maximum count, and progress while they go out
    begin
      int record;
      record = open_gap(310, 100_000, 103_333, 2, RECOVERY_RETRANS, 5, 4000, 1'b0);
      wait_quiet(4500);
      if (records[record].frames < 4 * 4)
        $fatal(1, "wide gap sent %0d requests", records[record].frames);
      record = open_gap(311, 200_000, 201_000, 4, RECOVERY_RETRANS, 5, 3000, 1'b0);
      while (records[record].frames < 3) @(posedge clk);
      change_gap(record, 200_600, 201_000);
      wait_quiet(3500);
    end
    cases["wide_and_progress"]++;

    // two channels on one session with the same range, told apart by reply port
    begin
      int first;
      int second;
      first  = open_gap(320, 7_000, 7_250, 0, RECOVERY_RETRANS, 8, 3000, 1'b1);
      second = open_gap(321, 7_000, 7_250, 0, RECOVERY_RETRANS, 8, 3000, 1'b1);
      wait_quiet(3500);
      if ((records[first].frames < 3) || (records[second].frames < 3)) $fatal(1, "shared session");
    end
    cases["shared_session"]++;

    // token bucket: many gaps of one limited session at once
    begin
      longint earlier;
      earlier = session_frames[4].size();
      for (int index = 0; index < 24; index++) begin
        void'(open_gap(330 + index, 1000 * index, 1000 * index + 150, 4, RECOVERY_RETRANS, 5, 1500,
                       1'b0));
      end
      wait_quiet(2000);
      check_tokens(4);
      check_tokens(5);
      if (session_frames[4].size() - earlier < 24) $fatal(1, "token bucket starved the session");
    end
    cases["token_bucket"]++;

    // a rewrite of a token word empties that session's bucket only, while its neighbour holds tokens
    begin
      longint written;
      longint first_frame[2];
      sessions[4].token_interval = 100;
      sessions[4].bucket_depth   = 2;
      reg_write_word('h20 * 4 + 4 * 5, session_word(4, 5));
      wait_us(260);
      // the first retry comes after the token, so the waiting request is still wanted
      sessions[5].first_backoff = 300;
      reg_write_word('h20 * 5 + 4 * 4, session_word(5, 4));
      sessions[5].token_interval = 100;
      sessions[5].bucket_depth   = 2;
      reg_write_word('h20 * 5 + 4 * 5, session_word(5, 5));
      written = cycle;
      void'(open_gap(341, 9_000, 9_010, 4, RECOVERY_RETRANS, 2, 400, 1'b0));
      void'(open_gap(342, 9_000, 9_010, 5, RECOVERY_RETRANS, 2, 400, 1'b0));
      wait_quiet(700);
      for (int index = 0; index < 2; index++) begin
        first_frame[index] = -1;
        for (int frame = 0; frame < session_frames[4+index].size(); frame++) begin
          if ((first_frame[index] < 0) && (session_frames[4+index][frame] >= written)) begin
            first_frame[index] = session_frames[4+index][frame];
          end
        end
        if (first_frame[index] < 0) $fatal(1, "no request of session %0d", 4 + index);
      end
      if (first_frame[0] - written > us_to_cycles(50)) begin
        $fatal(1, "session 4 waited %0d cycles with tokens", first_frame[0] - written);
      end
      if (first_frame[1] - written < us_to_cycles(98)) begin
        $fatal(1, "session 5 sent %0d cycles after its bucket was emptied",
               first_frame[1] - written);
      end
      sessions[4].token_interval = 5;
      sessions[4].bucket_depth   = 3;
      reg_write_word('h20 * 4 + 4 * 5, session_word(4, 5));
      sessions[5].first_backoff  = 4;
      sessions[5].token_interval = 2;
      sessions[5].bucket_depth   = 1;
      reg_write_word('h20 * 5 + 4 * 4, session_word(5, 4));
      reg_write_word('h20 * 5 + 4 * 5, session_word(5, 5));
    end
    cases["token_rewrite"]++;

    // after a long time with nothing armed, a deadline in the current level-1 slot is still met
    begin
      wait_us(700);
      while ((now_us & 32'hFF) > 150) @(posedge clk);
      void'(open_gap(343, 11_000, 11_020, 0, RECOVERY_MARK_LOST, 40, 300, 1'b1));
      wait_quiet(400);
    end
    cases["idle_wheel"]++;

    // snapshot mode, with and without a snapshot request
    for (int index = 0; index < 8; index++) begin
      void'(open_gap(
          360 + index,
          500 * index,
          500 * index + 80,
          (index % 2 == 0) ? 3 : 0,
          RECOVERY_SNAPSHOT,
          12,
          150,
          1'b1
      ));
    end
    wait_quiet(400);
    cases["snapshot"]++;

    // random traffic on all sessions, with long bounds for the upper wheel levels
    event_ready_percent = 50;
    req_ready_percent   = 60;
    for (int index = 0; index < 6; index++) begin
      int record;
      record = open_gap(
          400 + index,
          90_000 * index,
          90_000 * index + 20,
          9,
          RECOVERY_MARK_LOST,
          100 + 50 * index,
          66_000 + 1_500 * index,
          1'b1
      );
      records[record].close_on_line_wait = 1'b0;
      records[record].keep = 1'b1;
      long_records.push_back(record);
    end
    for (int step = 0; step < 2500; step++) begin
      int action;
      action = $urandom_range(99);
      if (action < 40) begin
        longint start;
        start = longint'($urandom) << 8;
        void'(open_gap(
            $urandom_range(
                NUM_CHANNELS - 1
            ),
            start,
            start + $urandom_range(
                1, 900
            ),
            $urandom_range(
                NUM_SESSIONS - 1
            ),
            recovery_mode_e'($urandom_range(
                2
            )),
            $urandom_range(
                0, 40
            ),
            $urandom_range(
                20, 700
            ),
            1'b0
        ));
      end else if (action < 60) begin
        int record;
        record = $urandom_range(RECORDS - 1);
        if (records[record].open && !records[record].final_seen && !records[record].keep) begin
          close_gap(record);
        end
      end else if (action < 75) begin
        int record;
        record = $urandom_range(RECORDS - 1);
        if (records[record].open && !records[record].final_seen && !records[record].keep &&
            (records[record].end_seq - records[record].start > 4)) begin
          longint middle;
          middle = records[record].start + (records[record].end_seq - records[record].start) / 2;
          if ($urandom_range(1) == 0) begin
            if (split_gap(record, middle - 1, middle + 1) >= 0) split_frames++;
          end else begin
            change_gap(record, records[record].start + 1, records[record].end_seq);
          end
        end
      end
      repeat ($urandom_range(1, 3 * CYCLES_PER_US)) @(posedge clk);
    end
    wait_quiet(80_000);
    foreach (long_records[index]) begin
      if (records[long_records[index]].final_cycle >= 0) $fatal(1, "long bound not reached");
    end
    cases["random"]++;
    for (int s = 0; s < NUM_SESSIONS; s++) check_tokens(s);

    // reset in mid-traffic, then nothing of the old gaps comes out
    for (int round = 0; round < 2; round++) begin
      for (int index = 0; index < 60; index++) begin
        void'(open_gap(
            index,
            1000 * index,
            1000 * index + 300,
            index % NUM_SESSIONS,
            recovery_mode_e'(index % 3),
            $urandom_range(
                0, 8
            ),
            100,
            1'b0
        ));
      end
      repeat ($urandom_range(5, 20) * CYCLES_PER_US) @(posedge clk);
      @(negedge clk);
      rst_n = 1'b0;
      repeat ($urandom_range(1, 4)) @(posedge clk);
      reset_model();
      for (int record = 0; record < RECORDS; record++) records[record].close_cycle = -STALE_GRACE;
      @(negedge clk);
      rst_n = 1'b1;
      reg_valid = 1'b1;
      reg_write = 1'b0;
      reg_addr = 13'h0;
      @(posedge clk);
      while (!reg_ready) @(posedge clk);
      @(negedge clk);
      reg_valid = 1'b0;
      while (!reg_rvalid) @(posedge clk);
      #0.1;
      if (reg_rdata != 0) $fatal(1, "session register not reset");
      if (open_gaps != 0) $fatal(1, "open gaps after reset");
      wait_us(50);
      if ((event_valid || req_tvalid)) $fatal(1, "output after reset without gaps");
      default_sessions();
      for (int index = 0; index < 20; index++) begin
        void'(open_gap(
            index,
            1000 * index,
            1000 * index + 300,
            index % 8,
            recovery_mode_e'(index % 3),
            10,
            120,
            1'b0
        ));
      end
      wait_quiet(400);
    end
    cases["reset"]++;

    // Expiries wait behind a full event fifo while changes of another record arrive one a
    // cycle, and the port opens again while the changes go on. Every line wait must still
    // expire within the lag limit.
    begin
      int changed;
      changed = open_gap(400, 900_000, 900_010, 8, RECOVERY_MARK_LOST, 1000, 3000, 1'b0);
      records[changed].close_on_line_wait = 1'b0;
      wait_us(2);
      event_ready_percent = 0;
      for (int index = 0; index < 12; index++) begin
        void'(open_gap(
            410 + index,
            910_000 + 100 * index,
            910_000 + 100 * index + 5,
            8 + index % 8,
            RECOVERY_MARK_LOST,
            4,
            300,
            1'b1
        ));
      end
      fork
        begin
          for (int count = 0; count < us_to_cycles(6 + 2 * LATE_US); count++) begin
            change_gap(changed, 900_000, 900_010);
            @(posedge clk);
          end
        end
        begin
          wait_us(8);
          event_ready_percent = 100;
        end
      join
      close_gap(changed);
      wait_quiet(400);
    end
    cases["walk_under_changes"]++;

    // A walker job finds a job of an update ahead of it at its commit while changes of another
    // record arrive one a cycle. The resumed round's change lands at every point around the
    // walk of a line wait, and every line wait must still be requested within the lag limit.
    make_session(14, 1'b0, 1000, 3, 100, 0, 0, 1'b0);
    program_session(14);
    kick_walk_waits = 0;
    begin
      int changed;
      int resumed;
      int record;
      longint resumed_end;
      logic [31:0] deadline;
      changed = open_gap(401, 920_000, 920_010, 8, RECOVERY_MARK_LOST, 1000, 3000, 1'b0);
      records[changed].close_on_line_wait = 1'b0;
      resumed = open_gap(402, 930_000, 930_004, 14, RECOVERY_RETRANS, 2, 3000, 1'b0);
      resumed_end = 930_004;
      for (int lead = 0; lead < 40; lead++) begin
        while (dut.u_wheel.rec_want_r[resumed] ||
               (dut.u_wheel.shadow_r[resumed].timer.phase != dfh_rcv_pkg::PHASE_RETRY))
        @(posedge clk);
        record = open_gap(403, 940_000 + 100 * lead, 940_000 + 100 * lead + 5, 14, RECOVERY_RETRANS,
                          4, 300, 1'b1);
        repeat (16) @(posedge clk);
        deadline = dut.u_wheel.shadow_r[record].timer.deadline;
        while (now_us != deadline - 1) @(posedge clk);
        for (int count = 0; count < us_to_cycles(2 + 4 + LATE_US); count++) begin
          change_gap(changed, 920_000, 920_010);
          if (count == 12 + lead) begin
            resumed_end++;
            change_gap(resumed, 930_000, resumed_end);
          end
          @(posedge clk);
        end
        while (records[record].frames == 0) @(posedge clk);
        close_gap(record);
      end
      close_gap(changed);
      close_gap(resumed);
      wait_quiet(400);
    end
    $display("%0d walker jobs met a job of an update at the commit", kick_walk_waits);
    if (kick_walk_waits == 0) $fatal(1, "no walker job met a job of an update at its commit");
    cases["walk_under_kicks"]++;

    event_ready_percent = 100;
    req_ready_percent   = 100;
    wait_us(10);
    $display(
        "%0d level 1 and %0d level 2 cascades, %0d splits due at once, %0d during a cascade, %0d token waits",
        cascades_l1, cascades_l2, split_due_now, split_cascades, token_waits);
    $display("%0d rounds resumed by a change, %0d joined by a split, %0d passes with moved bounds",
             rounds_resumed, rounds_joined, passes_moved);
    if ((events_checked < 300) || (frames_checked < 300) || (attempts_checked < 50) ||
        (split_frames < 20) || (bound_events < 50) || (retry_limit_events < 20) ||
        (snapshot_wait_events < 4) ||
        (cascades_l1 < 20) || (cascades_l2 < 6) || (token_waits < 20) || (open_gap_checks < 100) ||
        (rounds_resumed < 4) || (rounds_joined < 4) || (passes_moved < 2)) begin
      $fatal(1, "too few checks: %0d events, %0d frames, %0d attempts, %0d splits", events_checked,
             frames_checked, attempts_checked, split_frames);
    end
    $display(
        "%0d expiries (%0d line wait, %0d snapshot wait, %0d retry limit, %0d bound), %0d stale",
        events_checked, line_wait_events, snapshot_wait_events, retry_limit_events, bound_events,
        stale_events);
    $display("%0d request frames (%0d timed attempts, %0d after close), %0d splits, %0d reads",
             frames_checked, attempts_checked, stale_frames, split_frames, reads_checked);
    wait (fast_done);
    if (!lap_done) $fatal(1, "long stop check did not finish");
    cases["long_stop"]++;
    foreach (cases[name]) $display("case %s", name);
    $display("PASS tb_dfh_rcv");
    $finish;
  end

endmodule
