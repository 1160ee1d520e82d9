`timescale 1ns / 1ps

module tb_dfh_hdr;

  import dfh_pkg::*;

  localparam int MAX_LATENCY = 4;
  localparam int READ_TIMEOUT = 8;
  localparam int WATCHDOG_CYCLES = 400_000;
  localparam int CHANNEL_POOL = 48;
  localparam int TABLE_W = 32 * CHAN_CFG_WORDS;

  // field bits of each table word, from the channel and descriptor tables of the specification
  localparam logic [31:0] CHAN_WORD_FIELDS[8] = '{
      32'h000F_FF7F,
      32'h003F_3F3F,
      32'hFFFF_3FFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'h00FF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF
  };
  localparam logic [31:0] DESC_WORD_FIELDS[8] = '{
      32'h073F_073F,
      32'hFFFF_3F03,
      32'h0000_1F3F,
      32'hFF07_FFFF,
      32'hFFFF_3F3F,
      32'h0000_0000,
      32'h0000_0000,
      32'h0000_0000
  };

  logic clk;
  logic rst_n;
  logic init_done;
  logic res_valid;
  lkp_result_t res;
  logic event_valid;
  logic event_ready;
  seq_event_t event_in;
  logic rcv_event_valid;
  logic rcv_event_ready;
  seq_event_t rcv_event_in;
  logic stall;
  logic pkt_valid;
  seq_pkt_t pkt;
  logic tbl_valid;
  logic tbl_ready;
  logic tbl_write;
  logic tbl_desc;
  logic [CHANNEL_W-1:0] tbl_index;
  logic [2:0] tbl_word;
  logic [31:0] tbl_wdata;
  logic tbl_rvalid;
  logic [31:0] tbl_rdata;

  dfh_hdr dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_init_done  (init_done),
      .i_res_valid  (res_valid),
      .i_res        (res),
      .i_event_valid(event_valid),
      .o_event_ready(event_ready),
      .i_event      (event_in),
      .i_rcv_event_valid(rcv_event_valid),
      .o_rcv_event_ready(rcv_event_ready),
      .i_rcv_event      (rcv_event_in),
      .i_stall      (stall),
      .o_pkt_valid  (pkt_valid),
      .o_pkt        (pkt),
      .i_tbl_valid  (tbl_valid),
      .o_tbl_ready  (tbl_ready),
      .i_tbl_write  (tbl_write),
      .i_tbl_desc   (tbl_desc),
      .i_tbl_index  (tbl_index),
      .i_tbl_word   (tbl_word),
      .i_tbl_wdata  (tbl_wdata),
      .o_tbl_rvalid (tbl_rvalid),
      .o_tbl_rdata  (tbl_rdata)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // reference tables
  logic [TABLE_W-1:0] chan_model[NUM_CHANNELS];
  logic [TABLE_W-1:0] desc_model[NUM_DESCRIPTORS];
  longint last_write_cycle;

  function automatic void clear_tables();
    for (int index = 0; index < NUM_CHANNELS; index++) chan_model[index] = '0;
    for (int index = 0; index < NUM_DESCRIPTORS; index++) desc_model[index] = '0;
  endfunction

  // extraction rules
  function automatic logic [7:0] window_byte(logic [WINDOW_W-1:0] window, int index);
    return (index < WINDOW_BYTES) ? window[8*index+:8] : 8'h00;
  endfunction

  function automatic logic [SEQ_W-1:0] field_value(logic [WINDOW_W-1:0] window, int offset,
                                                   int bytes, logic big_endian);
    logic [SEQ_W-1:0] value;
    value = '0;
    for (int index = 0; index < bytes; index++) begin
      if (big_endian) value = {value[SEQ_W-9:0], window_byte(window, offset + index)};
      else value[8*index+:8] = window_byte(window, offset + index);
    end
    return value;
  endfunction

  function automatic seq_pkt_t expected_packet(lkp_result_t result, chan_cfg_t cfg,
                                               desc_cfg_t desc);
    seq_pkt_t expected;
    int limit;
    int seq_bytes;
    int count_bytes;
    logic malformed;
    logic [WINDOW_W-1:0] window;
    window = result.summary.window;
    expected = '0;
    expected.kind = EVENT_NONE;
    expected.hit = result.hit;
    expected.port = result.port;
    expected.tag = result.summary.tag;
    expected.channel = result.value.channel;
    expected.line = result.value.line;
    expected.timestamp = result.summary.timestamp;
    expected.payload_len = result.summary.payload_len;
    expected.cfg = cfg;
    expected.framing = '{
        per_message: desc.per_message,
        first_msg_offset: desc.first_msg_offset,
        len_offset: desc.len_offset,
        len_width: desc.len_width,
        len_big_endian: desc.len_big_endian,
        len_adder: desc.len_adder
    };

    limit = (result.summary.payload_len < WINDOW_BYTES) ? int'(result.summary.payload_len) :
        WINDOW_BYTES;
    seq_bytes = desc.seq_64 ? 8 : 4;
    count_bytes = (desc.count_width == FIELD_1_BYTE) ? 1 : 2;
    malformed = (int'(desc.seq_offset) + seq_bytes > limit);
    if (desc.per_message) begin
      if ((desc.count_width == FIELD_4_BYTES) || (desc.count_width == FIELD_8_BYTES)) begin
        malformed = 1'b1;
      end
      if (int'(desc.count_offset) + count_bytes > limit) malformed = 1'b1;
    end
    if (desc.hb_match && (int'(desc.hb_offset) + 1 > limit)) malformed = 1'b1;
    if (desc.session_len > 16) malformed = 1'b1;
    if ((desc.session_len != 0) && (int'(desc.session_offset) + int'(desc.session_len) > limit)) begin
      malformed = 1'b1;
    end
    if (int'(desc.first_msg_offset) > int'(result.summary.payload_len)) malformed = 1'b1;
    if (result.value.line == LINE_SNAPSHOT) begin
      if (int'(desc.last_applied_offset) + seq_bytes > limit) malformed = 1'b1;
      if (int'(desc.flag_offset) + 1 > limit) malformed = 1'b1;
    end

    expected.seq = field_value(window, desc.seq_offset, seq_bytes, desc.seq_big_endian);
    expected.count = desc.per_message ? COUNT_W
        '(field_value(window, desc.count_offset, count_bytes, desc.count_big_endian)) : COUNT_W'(1);
    expected.heartbeat = (desc.per_message && desc.hb_count_zero && (expected.count == 0)) ||
        (desc.hb_match &&
         ((window_byte(window, desc.hb_offset) & desc.hb_mask) == desc.hb_value));
    if (desc.per_message && (expected.count == 0) && !expected.heartbeat) malformed = 1'b1;
    for (int index = 0; index < SESSION_ID_BYTES; index++) begin
      if (index < int'(desc.session_len)) begin
        expected.session_id[8*index+:8] = window_byte(window, desc.session_offset + index);
      end
    end
    if (result.value.line == LINE_SNAPSHOT) begin
      expected.last_applied =
          field_value(window, desc.last_applied_offset, seq_bytes, desc.seq_big_endian);
      expected.snap_begin = (window_byte(window, desc.flag_offset) & desc.begin_mask) != 0;
      expected.snap_end = (window_byte(window, desc.flag_offset) & desc.end_mask) != 0;
    end
    expected.malformed = malformed;
    return expected;
  endfunction

  function automatic desc_cfg_t descriptor_of(chan_cfg_t cfg, line_e line);
    case (line)
      LINE_RETRANS: return desc_cfg_t'(desc_model[cfg.reply_desc]);
      LINE_SNAPSHOT: return desc_cfg_t'(desc_model[cfg.snapshot_desc]);
      default: return desc_cfg_t'(desc_model[cfg.live_desc]);
    endcase
  endfunction

  // stimulus: random descriptors biased toward well-formed packets
  function automatic logic [TABLE_W-1:0] random_descriptor();
    desc_cfg_t desc;
    for (int word = 0; word < DESC_CFG_WORDS; word++) desc[32*word+:32] = $urandom;
    desc.seq_offset = OFFSET_W'($urandom_range(0, 60));
    desc.count_offset = OFFSET_W'($urandom_range(0, 62));
    desc.count_width = ($urandom_range(9) == 0) ? field_width_e'($urandom_range(2, 3)) :
        field_width_e'($urandom_range(1));
    desc.hb_offset = OFFSET_W'($urandom);
    desc.hb_mask = 8'(1 << $urandom_range(7)) | (($urandom_range(1) == 0) ? 8'($urandom) : 8'h00);
    desc.hb_value = desc.hb_mask & 8'($urandom);
    desc.session_len = ($urandom_range(9) == 0) ? 5'($urandom_range(17, 31)) :
        5'($urandom_range(16));
    desc.session_offset =
        OFFSET_W'($urandom_range(0, 63 - ((desc.session_len > 16) ? 0 : int'(desc.session_len))));
    desc.first_msg_offset = 8'($urandom_range(0, ($urandom_range(9) == 0) ? 255 : 64));
    desc.last_applied_offset = OFFSET_W'($urandom_range(0, 60));
    desc.flag_offset = OFFSET_W'($urandom);
    return TABLE_W'(desc);
  endfunction

  // a window that often hits the heartbeat pattern or a zero count
  function automatic logic [WINDOW_W-1:0] random_window(desc_cfg_t desc);
    logic [WINDOW_W-1:0] window;
    for (int word = 0; word < WINDOW_W / 32; word++) window[32*word+:32] = $urandom;
    if ($urandom_range(3) == 0) begin
      window[8*desc.count_offset+:8] = 8'h00;
      if (desc.count_offset < WINDOW_BYTES - 1) window[8*(desc.count_offset+1)+:8] = 8'h00;
    end
    if ($urandom_range(3) == 0) begin
      window[8*desc.hb_offset+:8] = (window[8*desc.hb_offset+:8] & ~desc.hb_mask) | desc.hb_value;
    end
    return window;
  endfunction

  int channel_pool[CHANNEL_POOL];

  // lookup results, never more than seven in eight cycles
  int res_percent;
  int miss_percent;
  int stall_percent;
  int event_percent;
  logic [2:0] slot;

  always @(posedge clk) begin
    slot  <= rst_n ? slot + 1'b1 : '0;
    stall <= ($urandom_range(99) < stall_percent);
    if (!rst_n) begin
      res_valid <= 1'b0;
    end else if ((slot != 3'd7) && ($urandom_range(99) < res_percent)) begin
      lkp_result_t result;
      chan_cfg_t cfg;
      logic [32*($bits(lkp_result_t)/32+1)-1:0] bits;
      for (int word = 0; word < $bits(lkp_result_t) / 32 + 1; word++) bits[32*word+:32] = $urandom;
      result = lkp_result_t'(bits[$bits(lkp_result_t)-1:0]);
      result.value.channel = CHANNEL_W'(channel_pool[$urandom_range(CHANNEL_POOL-1)]);
      result.hit = ($urandom_range(99) >= miss_percent) && init_done;
      cfg = chan_cfg_t'(chan_model[result.value.channel]);
      result.summary.window = random_window(descriptor_of(cfg, result.value.line));
      if ($urandom_range(3) == 0) result.summary.payload_len = LEN_W'($urandom_range(0, 70));
      res <= result;
      res_valid <= 1'b1;
    end else begin
      res_valid <= 1'b0;
    end
  end

  // events, held until taken, also across a reset
  always @(posedge clk) begin
    if (!event_valid || event_ready) begin
      if ($urandom_range(99) < event_percent) begin
        event_in.kind <= event_kind_e'($urandom_range(1, 7));
        event_in.channel <= CHANNEL_W'(channel_pool[$urandom_range(CHANNEL_POOL-1)]);
        event_in.gap_record <= GAP_REC_W'($urandom);
        event_in.arg <= $urandom;
        event_valid <= 1'b1;
      end else begin
        event_valid <= 1'b0;
      end
    end
  end

  // recovery engine events, timer expiries and request outcomes only
  int rcv_event_percent;

  always @(posedge clk) begin
    if (!rcv_event_valid || rcv_event_ready) begin
      if ($urandom_range(99) < rcv_event_percent) begin
        rcv_event_in.kind <= ($urandom_range(1) == 0) ? EVENT_TIMER : EVENT_REQUEST_DONE;
        rcv_event_in.channel <= CHANNEL_W'(channel_pool[$urandom_range(CHANNEL_POOL-1)]);
        rcv_event_in.gap_record <= GAP_REC_W'($urandom);
        rcv_event_in.arg <= $urandom;
        rcv_event_valid <= 1'b1;
      end else begin
        rcv_event_valid <= 1'b0;
      end
    end
  end

  // expected outputs in acceptance order
  typedef struct {
    seq_pkt_t  pkt;
    desc_cfg_t desc;
    longint    cycle;
    logic      exact;
  } expect_t;
  expect_t expected_queue[$];
  longint packets_checked;
  longint fields_checked;
  longint malformed_seen;
  longint heartbeats_seen;
  longint events_checked;
  longint misses_checked;
  longint rcv_events_taken;
  longint contended_takes;
  int reg_streak;
  int rcv_streak;
  int latency;

  // field cases that a run must reach
  int cover_bins[string];

  function automatic void cover_fields(seq_pkt_t expected, desc_cfg_t desc);
    string name;
    name = $sformatf("seq_%0d_%s", desc.seq_64 ? 64 : 32, desc.seq_big_endian ? "be" : "le");
    cover_bins[name]++;
    if (desc.per_message) begin
      name = $sformatf(
          "count_%0d_%s",
          (desc.count_width == FIELD_1_BYTE) ? 1 : 2,
          desc.count_big_endian ? "be" : "le"
      );
      cover_bins[name]++;
    end else begin
      cover_bins["per_packet"]++;
    end
    if (expected.heartbeat && desc.per_message && desc.hb_count_zero && (expected.count == 0)) begin
      cover_bins["heartbeat_count_zero"]++;
    end
    if (expected.heartbeat && desc.hb_match) cover_bins["heartbeat_pattern"]++;
    if (desc.session_len == 16) cover_bins["session_16"]++;
    if ((desc.session_len != 0) && (desc.session_len < 16)) cover_bins["session_short"]++;
    if (expected.line == LINE_SNAPSHOT) begin
      cover_bins["snapshot"]++;
      if (expected.snap_begin) cover_bins["snap_begin"]++;
      if (expected.snap_end) cover_bins["snap_end"]++;
    end
    if ((expected.payload_len < WINDOW_BYTES) && (expected.payload_len != 0)) begin
      cover_bins["short_payload"]++;
    end
  endfunction

  logic in_reset;
  always @(posedge clk) in_reset <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (in_reset && (tbl_ready || event_ready || rcv_event_ready)) $fatal(1, "ready during reset");
      reg_streak = 0;
      rcv_streak = 0;
      expected_queue.delete();
    end else begin
      if (event_ready && (res_valid || stall)) $fatal(1, "event ready beside a result or stall");
      if (event_ready && !init_done) $fatal(1, "event ready during initialization");
      if (rcv_event_ready && (res_valid || stall || !init_done)) begin
        $fatal(1, "recovery event ready outside a free slot");
      end
      if (event_valid && event_ready && rcv_event_valid && rcv_event_ready) begin
        $fatal(1, "both event sources taken in one cycle");
      end

      // neither source is passed over twice in a row while it waits
      if (event_valid && event_ready) begin
        rcv_streak = 0;
        if (rcv_event_valid) begin
          reg_streak++;
          contended_takes++;
        end
      end
      if (rcv_event_valid && rcv_event_ready) begin
        reg_streak = 0;
        rcv_events_taken++;
        if (event_valid) begin
          rcv_streak++;
          contended_takes++;
        end
      end
      if ((reg_streak > 1) || (rcv_streak > 1)) $fatal(1, "event arbitration is not fair");
      if (res_valid) begin
        expect_t   entry;
        chan_cfg_t cfg;
        cfg = chan_cfg_t'(chan_model[res.value.channel]);
        entry.desc = descriptor_of(cfg, res.value.line);
        entry.pkt = expected_packet(res, cfg, entry.desc);
        entry.cycle = cycle;
        entry.exact = init_done && (cycle > last_write_cycle + 3);
        expected_queue.push_back(entry);
      end else if ((event_valid && event_ready) || (rcv_event_valid && rcv_event_ready)) begin
        expect_t entry;
        seq_event_t taken;
        taken = (event_valid && event_ready) ? event_in : rcv_event_in;
        entry.pkt = '0;
        entry.pkt.kind = taken.kind;
        entry.pkt.channel = taken.channel;
        entry.pkt.gap_record = taken.gap_record;
        entry.pkt.event_arg = taken.arg;
        entry.pkt.hit = 1'b1;
        entry.pkt.cfg = chan_cfg_t'(chan_model[taken.channel]);
        entry.cycle = cycle;
        entry.exact = (cycle > last_write_cycle + 3);
        expected_queue.push_back(entry);
      end

      if (pkt_valid) begin
        expect_t entry;
        if (expected_queue.size() == 0) $fatal(1, "output without input");
        entry = expected_queue.pop_front();
        if (latency < 0) latency = int'(cycle - entry.cycle);
        if ((cycle - entry.cycle != latency) || (latency > MAX_LATENCY)) begin
          $fatal(1, "latency %0d, first was %0d", cycle - entry.cycle, latency);
        end
        if (pkt.kind != entry.pkt.kind) $fatal(1, "kind or order");
        if (entry.pkt.kind != EVENT_NONE) begin
          if ((pkt.channel != entry.pkt.channel) || (pkt.gap_record != entry.pkt.gap_record) ||
              (pkt.event_arg != entry.pkt.event_arg) || !pkt.hit) begin
            $fatal(1, "event fields");
          end
          if (entry.exact) begin
            events_checked++;
            if (pkt.cfg != entry.pkt.cfg) $fatal(1, "event configuration");
          end
        end else if (!entry.pkt.hit) begin
          misses_checked++;
          if (pkt.hit || (pkt.port != entry.pkt.port) || (pkt.tag != entry.pkt.tag)) begin
            $fatal(1, "miss fields");
          end
        end else begin
          packets_checked++;
          if (!pkt.hit || (pkt.port != entry.pkt.port) || (pkt.tag != entry.pkt.tag) ||
              (pkt.channel != entry.pkt.channel) || (pkt.line != entry.pkt.line) ||
              (pkt.timestamp != entry.pkt.timestamp) ||
              (pkt.payload_len != entry.pkt.payload_len)) begin
            $fatal(1, "packet fields from the result");
          end
          if (entry.exact) begin
            if (pkt.cfg != entry.pkt.cfg) $fatal(1, "packet configuration");
            if (pkt.framing != entry.pkt.framing) $fatal(1, "framing");
            if (pkt.malformed != entry.pkt.malformed) begin
              $fatal(1, "malformed %0d, expected %0d at cycle %0d", pkt.malformed,
                     entry.pkt.malformed, cycle);
            end
            if (entry.pkt.malformed) begin
              malformed_seen++;
            end else begin
              fields_checked++;
              cover_fields(entry.pkt, entry.desc);
              if (entry.pkt.heartbeat) heartbeats_seen++;
              if (pkt.seq != entry.pkt.seq)
                $fatal(1, "seq %h, expected %h", pkt.seq, entry.pkt.seq);
              if (pkt.count != entry.pkt.count) $fatal(1, "count");
              if (pkt.heartbeat != entry.pkt.heartbeat) $fatal(1, "heartbeat");
              if (pkt.session_id != entry.pkt.session_id) $fatal(1, "session id");
              if (pkt.last_applied != entry.pkt.last_applied) $fatal(1, "last applied");
              if ((pkt.snap_begin != entry.pkt.snap_begin) || (pkt.snap_end != entry.pkt.snap_end)) begin
                $fatal(1, "snapshot flags");
              end
            end
          end
        end
      end
      if ((expected_queue.size() > 0) && (cycle - expected_queue[0].cycle > MAX_LATENCY)) begin
        $fatal(1, "output missing");
      end
    end
  end

  // table port: one request at a time, reads checked against the model
  logic read_waiting;
  logic [31:0] read_expected;
  logic [31:0] read_data;
  longint read_cycle;
  longint reads_checked;
  int field_reads_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_waiting = 1'b0;
    end else begin
      if (tbl_ready && !init_done) $fatal(1, "table ready during initialization");
      if (tbl_rvalid) begin
        if (!read_waiting) $fatal(1, "read data without a read");
        if (tbl_rdata != read_expected) begin
          $fatal(1, "table read %h, expected %h", tbl_rdata, read_expected);
        end
        read_data = tbl_rdata;
        read_waiting = 1'b0;
        reads_checked++;
      end
      if (read_waiting && (cycle - read_cycle > READ_TIMEOUT)) $fatal(1, "table read lost");
      if (tbl_valid && tbl_ready) begin
        if (tbl_write) begin
          if (tbl_desc) begin
            desc_model[tbl_index[DESC_W-1:0]][32*tbl_word+:32] =
                tbl_wdata & DESC_WORD_FIELDS[tbl_word];
          end else begin
            chan_model[tbl_index][32*tbl_word+:32] = tbl_wdata & CHAN_WORD_FIELDS[tbl_word];
          end
          last_write_cycle = cycle;
        end else begin
          if (read_waiting) $fatal(1, "second read accepted");
          read_waiting = 1'b1;
          read_cycle = cycle;
          read_expected = tbl_desc ? desc_model[tbl_index[DESC_W-1:0]][32*tbl_word+:32] :
              chan_model[tbl_index][32*tbl_word+:32];
        end
      end
    end
  end

  // inputs change at the falling edge, so a request is never taken twice
  task automatic table_access(logic write, logic desc, int index, int word, logic [31:0] data);
    int waited;
    @(negedge clk);
    tbl_valid = 1'b1;
    tbl_write = write;
    tbl_desc = desc;
    tbl_index = CHANNEL_W'(index);
    tbl_word = 3'(word);
    tbl_wdata = data;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "table access not taken");
    end while (!tbl_ready);
    @(negedge clk);
    tbl_valid = 1'b0;
    while (read_waiting) @(negedge clk);
  endtask

  task automatic random_table_read();
    logic desc;
    desc = ($urandom_range(1) == 0);
    table_access(1'b0, desc, desc ? $urandom_range(NUM_DESCRIPTORS - 1
                 ) : channel_pool[$urandom_range(CHANNEL_POOL-1)], $urandom_range(7), '0);
  endtask

  // all ones in every word of a table entry read back as its field bits alone
  task automatic check_field_bits(logic desc, int index);
    for (int word = 0; word < 8; word++) table_access(1'b1, desc, index, word, '1);
    for (int word = 0; word < 8; word++) begin
      logic [31:0] fields;
      fields = desc ? DESC_WORD_FIELDS[word] : CHAN_WORD_FIELDS[word];
      table_access(1'b0, desc, index, word, '0);
      if (read_data !== fields) begin
        $fatal(1, "%s %0d word %0d read %h after all ones, expected %h",
               desc ? "descriptor" : "channel", index, word, read_data, fields);
      end
      field_reads_checked++;
    end
  endtask

  task automatic load_tables();
    for (int desc = 0; desc < NUM_DESCRIPTORS; desc++) begin
      logic [TABLE_W-1:0] value;
      value = random_descriptor();
      for (int word = 0; word < DESC_CFG_WORDS; word++) begin
        table_access(1'b1, 1'b1, desc, word, value[32*word+:32]);
      end
    end
    // the last few channels of the pool keep their cleared entry
    for (int index = 0; index < CHANNEL_POOL - 4; index++) begin
      for (int word = 0; word < CHAN_CFG_WORDS; word++) begin
        table_access(1'b1, 1'b0, channel_pool[index], word, $urandom);
      end
    end
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!init_done) begin
      @(posedge clk);
      waited++;
      if (waited > 1000) $fatal(1, "initialization did not complete");
    end
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    event_valid = 1'b0;
    rcv_event_valid = 1'b0;
    rcv_event_in = '0;
    rcv_event_percent = 0;
    rcv_events_taken = 0;
    contended_takes = 0;
    reg_streak = 0;
    rcv_streak = 0;
    clear_tables();
    res = '0;
    event_in = '0;
    tbl_valid = 1'b0;
    tbl_write = 1'b0;
    tbl_desc = 1'b0;
    tbl_index = '0;
    tbl_word = '0;
    tbl_wdata = '0;
    slot = '0;
    res_percent = 0;
    miss_percent = 10;
    stall_percent = 0;
    event_percent = 0;
    latency = -1;
    last_write_cycle = -100;
    packets_checked = 0;
    fields_checked = 0;
    malformed_seen = 0;
    heartbeats_seen = 0;
    events_checked = 0;
    misses_checked = 0;
    reads_checked = 0;
    field_reads_checked = 0;
    clear_tables();
    for (int index = 0; index < CHANNEL_POOL; index++) begin
      channel_pool[index] = (index == 0) ?
          0 : ((index == 1) ? NUM_CHANNELS - 1 : $urandom_range(NUM_CHANNELS - 1));
    end
    // a table read and events are already waiting when reset ends, misses pass through
    res_percent   = 50;
    miss_percent  = 100;
    event_percent = 50;
    rcv_event_percent = 50;
    repeat (4) @(posedge clk);
    @(negedge clk);
    tbl_valid = 1'b1;
    tbl_write = 1'b0;
    tbl_desc  = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (tbl_ready || event_ready || rcv_event_ready) $fatal(1, "ready in the first cycle after reset");
    wait_init();
    @(negedge clk);
    tbl_valid = 1'b0;
    repeat (2 * MAX_LATENCY) @(posedge clk);
    for (int step = 0; step < 20; step++) random_table_read();
    check_field_bits(1'b1, NUM_DESCRIPTORS - 1);
    check_field_bits(1'b0, channel_pool[1]);

    // load both tables beside traffic, then check them by reading back
    miss_percent  = 10;
    res_percent   = 60;
    event_percent = 20;
    load_tables();
    for (int step = 0; step < 200; step++) random_table_read();

    // full traffic with events, stalls, reads and sparse writes
    for (int round = 0; round < 6; round++) begin
      res_percent   = (round % 2 == 0) ? 100 : 70;
      stall_percent = (round < 3) ? 10 : 40;
      event_percent = 60;
      rcv_event_percent = (round < 4) ? 60 : 100;
      for (int step = 0; step < 600; step++) begin
        repeat ($urandom_range(1, 20)) @(posedge clk);
        if ($urandom_range(9) == 0) begin
          logic desc;
          desc = ($urandom_range(1) == 0);
          if (desc) begin
            logic [TABLE_W-1:0] value;
            int index;
            value = random_descriptor();
            index = $urandom_range(NUM_DESCRIPTORS - 1);
            for (int word = 0; word < DESC_CFG_WORDS; word++) begin
              table_access(1'b1, 1'b1, index, word, value[32*word+:32]);
            end
          end else begin
            table_access(1'b1, 1'b0, channel_pool[$urandom_range(CHANNEL_POOL-1)], $urandom_range(7
                         ), $urandom);
          end
        end else begin
          random_table_read();
        end
      end
    end

    // reset in mid-traffic with a table read waiting, then every table reads zero again
    repeat ($urandom_range(1, 8)) @(posedge clk);
    rst_n <= 1'b0;
    repeat ($urandom_range(1, 3)) @(posedge clk);
    @(negedge clk);
    tbl_valid = 1'b1;
    tbl_write = 1'b0;
    tbl_desc  = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    clear_tables();
    miss_percent = 100;
    @(posedge clk);
    if (tbl_ready || event_ready || rcv_event_ready) $fatal(1, "ready in the first cycle after reset");
    wait_init();
    @(negedge clk);
    tbl_valid = 1'b0;
    miss_percent = 10;
    repeat (2 * MAX_LATENCY) @(posedge clk);
    for (int step = 0; step < 100; step++) random_table_read();
    load_tables();
    repeat (2000) @(posedge clk);
    res_percent   = 0;
    event_percent = 0;
    rcv_event_percent = 0;
    repeat (4 * MAX_LATENCY) @(posedge clk);

    if ((fields_checked < 1000) || (malformed_seen < 100) || (heartbeats_seen < 50) ||
        (events_checked < 100) || (misses_checked < 100) || (reads_checked < 500) ||
        (rcv_events_taken < 100) || (contended_takes < 50) || (field_reads_checked != 16)) begin
      $fatal(1, "too few checks: %0d fields, %0d malformed, %0d heartbeats, %0d events, %0d reads",
             fields_checked, malformed_seen, heartbeats_seen, events_checked, reads_checked);
    end
    $display("%0d packets (%0d fields, %0d malformed, %0d heartbeats), %0d misses, %0d events",
             packets_checked, fields_checked, malformed_seen, heartbeats_seen, misses_checked,
             events_checked);
    $display("%0d table reads, latency %0d", reads_checked, latency);
    $display("%0d recovery events, %0d taken against a waiting event", rcv_events_taken,
             contended_takes);
    begin
      string names[$];
      names = '{
          "seq_32_le",
          "seq_32_be",
          "seq_64_le",
          "seq_64_be",
          "count_1_le",
          "count_1_be",
          "count_2_le",
          "count_2_be",
          "per_packet",
          "heartbeat_count_zero",
          "heartbeat_pattern",
          "session_16",
          "session_short",
          "snapshot",
          "snap_begin",
          "snap_end",
          "short_payload"
      };
      foreach (names[index]) begin
        if (!cover_bins.exists(names[index]) || (cover_bins[names[index]] < 10)) begin
          $fatal(1, "case %s reached %0d times", names[index], cover_bins.exists(names[index]
                 ) ? cover_bins[names[index]] : 0);
        end
      end
    end
    $display("PASS tb_dfh_hdr");
    $finish;
  end

endmodule
