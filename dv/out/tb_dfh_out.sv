module tb_dfh_out;

  import dfh_pkg::*;

  localparam int CHANNELS = 10;
  localparam int OUTPUTS = 2;
  localparam int STREAM = 0;
  localparam int RING = 1;
  localparam int SKID_MAX = 24;
  // class queue depth and the skid that the stall leaves free
  localparam int QUEUE_DEPTH = 64;
  localparam int QUEUE_SKID = 32;
  localparam int STALL_LEVEL = QUEUE_DEPTH - QUEUE_SKID;
  // entries the unit can hold between its class queues and its outputs
  localparam int PIPE_ENTRIES = 14;
  localparam int LATENCY_MAX = 7;
  localparam int SHARE_SPAN = 512;
  localparam int SHARE_SLACK = 4;
  localparam int BACKLOG_LEVEL = 20;
  localparam int BACKLOG_TARGET = 28;
  localparam int IDLE_LIMIT = 20000;
  localparam longint CYCLE_LIMIT = 3000000;
  localparam int HALF_BEAT = OUT_KEEP_W - RECORD_BYTES;
  localparam int QUIESCE_OPEN_MAX = 4;
  localparam int MIN_RATE_PCT = 90;
  localparam int POP_GUARD = 3;
  localparam int MIN_RELEASE_PCT = 80;
  // dfh_buf presents a popped packet's first row five cycles after the release entry, and
  // eight ports of minimum frames bring 0.78 packets a cycle
  localparam int RELROW_DELAY = 5;
  localparam int MIN_BACKLOG_PCT = 78;
  localparam int CROSS_DELAY = 400;
  // the correction fifo of dfh_csr and the places it keeps free for corrections on their way
  localparam int FIX_DEPTH = 12;
  localparam int FIX_SLACK = 8;

  // payload shapes
  localparam int SHAPE_MIXED = 0;
  localparam int SHAPE_TINY = 1;
  localparam int SHAPE_BURST = 2;
  localparam int SHAPE_SINGLE = 3;

  // expected record, or a quiesce token, as it must leave one output
  class expect_c;
    bit token;
    bit by_channel;
    int index;
    int channel;
    int ring;
    int class_id;
    bit entry_last;
    longint order;
    byte unsigned data[$];
  endclass

  // release element of the model
  class element_c;
    bit rows_queued;
    rel_entry_t entry;
    item_header_t header;
    byte unsigned payload[$];
  endclass

  // release row
  class relrow_c;
    logic [CELL_W-1:0] first_cell;
    item_header_t header;
    logic [ROW_W-1:0] data;
    bit last;
    longint ready_cycle;
  endclass

  // payload a port presents for one delivered packet
  class packet_c;
    logic [TAG_W-1:0] tag;
    byte unsigned payload[$];
    longint ready_cycle;
  endclass

  logic clk;
  logic rst_n = 1'b0;

  logic dlv_valid = 1'b0;
  dlv_entry_t dlv;
  logic dlv_stall;
  logic [NUM_PORTS-1:0] port_valid = '0;
  logic [NUM_PORTS-1:0] port_ready;
  logic [NUM_PORTS-1:0][TAG_W-1:0] port_tag;
  logic [NUM_PORTS-1:0][ROW_W-1:0] port_data;
  logic [NUM_PORTS-1:0] port_last;
  logic [NUM_CLASSES-1:0][7:0] class_share;
  logic out_tvalid;
  logic out_tready = 1'b0;
  logic [OUT_DATA_W-1:0] out_tdata;
  logic [OUT_KEEP_W-1:0] out_tkeep;
  logic out_tlast;
  logic dma_valid;
  logic dma_ready = 1'b0;
  dma_beat_t dma;
  logic quiesced_valid;
  logic [CHANNEL_W-1:0] quiesced_channel;
  logic rel_valid = 1'b0;
  rel_entry_t rel;
  logic [NUM_CLASSES-1:0] rel_room;
  logic [NUM_CHANNELS-1:0] direct_busy;
  logic relrow_valid = 1'b0;
  logic relrow_ready;
  logic [CELL_W-1:0] relrow_cell;
  item_header_t relrow_header;
  logic [ROW_W-1:0] relrow_data;
  logic relrow_last;
  logic fix_valid;
  cnt_fix_t fix;
  logic fix_room = 1'b1;
  logic fix_busy;
  logic release_staged;

  dfh_out u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_test_mode       (1'b0),
      .i_group_gating    (1'b1),
      .o_group_clk_en    (),
      .i_dlv_valid       (dlv_valid),
      .i_dlv             (dlv),
      .o_dlv_stall       (dlv_stall),
      .i_port_valid      (port_valid),
      .o_port_ready      (port_ready),
      .i_port_tag        (port_tag),
      .i_port_data       (port_data),
      .i_port_last       (port_last),
      .i_rel_valid       (rel_valid),
      .i_rel             (rel),
      .o_rel_room        (rel_room),
      .o_direct_busy     (direct_busy),
      .i_relrow_valid    (relrow_valid),
      .o_relrow_ready    (relrow_ready),
      .i_relrow_cell     (relrow_cell),
      .i_relrow_header   (relrow_header),
      .i_relrow_data     (relrow_data),
      .i_relrow_last     (relrow_last),
      .i_class_share     (class_share),
      .o_out_tvalid      (out_tvalid),
      .i_out_tready      (out_tready),
      .o_out_tdata       (out_tdata),
      .o_out_tkeep       (out_tkeep),
      .o_out_tlast       (out_tlast),
      .o_dma_valid       (dma_valid),
      .i_dma_ready       (dma_ready),
      .o_dma             (dma),
      .o_quiesced_valid  (quiesced_valid),
      .o_quiesced_channel(quiesced_channel),
      .o_fix_valid       (fix_valid),
      .o_fix             (fix),
      .i_fix_room        (fix_room),
      .o_fix_busy        (fix_busy),
      .o_release_staged  (release_staged)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // channel model
  int channel_number[CHANNELS];
  int channel_class[CHANNELS];
  bit channel_stream[CHANNELS];
  bit channel_ring_en[CHANNELS];
  int channel_ring[CHANNELS];
  longint unsigned channel_next[CHANNELS];
  bit channel_session[CHANNELS];
  bit channel_quiescing[CHANNELS];
  int channel_index[int];

  // release model
  bit channel_release[CHANNELS];
  element_c release_queue[CHANNELS][$];
  expect_c expect_channel[OUTPUTS][CHANNELS][$];
  int unsent_direct[CHANNELS];
  longint last_direct_cycle[CHANNELS];
  bit eager_pop[CHANNELS];
  relrow_c relrow_queue[$];
  logic [CELL_W-1:0] next_cell;
  bit release_on;
  bit reset_pop;
  bit pop_first_cycle;
  int forced_pop;
  bit first_pop_taken;
  int pop_pct;
  int relrow_pct;
  int relrow_delay;
  bit room_pick;
  logic [NUM_CLASSES-1:0] rel_room_before;
  bit backlog_phase;
  longint backlog_rows;
  longint backlog_first;
  longint backlog_last;
  longint pops;
  longint relrows_taken;
  longint release_records_checked;
  longint direct_during_flight;
  longint room_refusals;
  longint release_quiesces;
  longint trims_planned;
  longint all_below_planned;

  // counter corrections, and the correction fifo of dfh_csr as dfh_out sees it
  cnt_fix_t expect_fix[CHANNELS][$];
  int fix_fill;
  bit fix_arrived;
  int fix_drain_pct;
  longint fixes_checked;
  longint marker_trims_planned;
  longint marker_below_planned;
  longint fix_room_low;
  bit trim_often;
  logic [4:0] fix_busy_history;

  // stimulus and expectations
  dlv_entry_t send_queue[$];
  packet_c port_queue[NUM_PORTS][$];
  int port_row[NUM_PORTS];
  logic [TAG_W-1:0] port_next_tag[NUM_PORTS];
  expect_c expect_queue[OUTPUTS][NUM_CLASSES][$];
  expect_c current[OUTPUTS];
  int current_beat[OUTPUTS];
  int pending[NUM_CLASSES];
  longint entry_order;

  // knobs
  int port_valid_pct;
  int tready_pct;
  int dma_ready_pct;
  int send_pct;
  bit outputs_blocked;
  int skid_budget;
  bit stall_seen;
  bit skid_full;
  bit rate_phase;
  int reset_cycles;
  bit reset_entry;
  int forced_port;
  longint rate_first;
  longint rate_last;
  longint rate_beats;
  bit stall_phase;
  int stall_cycles;
  bit room_phase;

  // measurements
  longint cycle;
  longint last_progress;
  longint sent_total;
  longint sent_history[$];
  bit latency_armed;
  longint latency_start;
  int latency_worst;
  int latency_runs;
  longint stream_beats;
  longint ring_beats;
  longint records_checked;
  longint messages_checked;
  longint malformed_checked;
  longint quiesces_checked;
  int stall_rises;

  // share windows over stream beats
  bit share_phase;
  int share_class_ring[SHARE_SPAN];
  bit [NUM_CLASSES-1:0] share_backlog_ring[SHARE_SPAN];
  int share_fill;
  int share_head;
  int share_count[NUM_CLASSES];
  int share_missing[NUM_CLASSES];
  longint share_windows_checked;

  bit previous_tvalid;
  bit previous_tready;
  logic [OUT_DATA_W-1:0] previous_tdata;
  logic [OUT_KEEP_W-1:0] previous_tkeep;
  logic previous_tlast;

  function automatic int pick(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic longint unsigned random64();
    return {$urandom, $urandom};
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  // record bytes as the record format lays them out
  function automatic void put_field(expect_c item, longint unsigned value, int bytes);
    for (int i = 0; i < bytes; i++) begin
      item.data.push_back(byte'(value >> (8 * i)));
    end
  endfunction

  function automatic void put_record(expect_c item, int rec_type, int flags, int channel,
                                     int line_port, int msg_len, longint unsigned seq,
                                     longint unsigned timestamp, longint unsigned count);
    put_field(item, rec_type, 1);
    put_field(item, flags, 1);
    put_field(item, channel, 2);
    put_field(item, line_port, 1);
    put_field(item, 0, 1);
    put_field(item, msg_len, 2);
    put_field(item, seq, 8);
    put_field(item, timestamp, 8);
    put_field(item, count, 8);
  endfunction

  function automatic expect_c copy_item(expect_c item);
    expect_c result = new();
    result.token = item.token;
    result.by_channel = item.by_channel;
    result.index = item.index;
    result.channel = item.channel;
    result.ring = item.ring;
    result.class_id = item.class_id;
    result.entry_last = 1'b0;
    result.order = item.order;
    result.data = item.data;
    return result;
  endfunction

  // hand the records of one entry to the outputs its channel names
  function automatic void expect_records(int index, expect_c records[$], bit quiesce);
    int class_id = channel_class[index];
    int finisher;
    entry_order++;
    foreach (records[i]) records[i].order = entry_order;
    if (channel_release[index]) begin
      expect_by_channel(index, records, quiesce);
      return;
    end
    if (quiesce) begin
      for (int out = 0; out < OUTPUTS; out++) begin
        expect_c token = new();
        token.token = 1'b1;
        token.channel = channel_number[index];
        token.class_id = class_id;
        token.order = entry_order;
        expect_queue[out][class_id].push_back(token);
      end
      pending[class_id]++;
      return;
    end
    if (records.size() == 0 || !(channel_stream[index] || channel_ring_en[index])) begin
      return;
    end
    finisher = channel_stream[index] ? STREAM : RING;
    for (int out = 0; out < OUTPUTS; out++) begin
      if ((out == STREAM) ? channel_stream[index] : channel_ring_en[index]) begin
        foreach (records[i]) begin
          expect_c item = copy_item(records[i]);
          item.entry_last = (out == finisher) && (i == records.size() - 1);
          expect_queue[out][class_id].push_back(item);
        end
      end
    end
    pending[class_id]++;
  endfunction

  // a channel with release traffic is checked in its own sequence order
  function automatic void expect_by_channel(int index, expect_c records[$], bit quiesce);
    for (int out = 0; out < OUTPUTS; out++) begin
      if (quiesce) begin
        expect_c token = new();
        token.token = 1'b1;
        token.by_channel = 1'b1;
        token.index = index;
        token.channel = channel_number[index];
        token.class_id = channel_class[index];
        expect_channel[out][index].push_back(token);
      end else if ((out == STREAM) ? channel_stream[index] : channel_ring_en[index]) begin
        foreach (records[i]) begin
          expect_c item = copy_item(records[i]);
          item.by_channel = 1'b1;
          item.index = index;
          expect_channel[out][index].push_back(item);
        end
      end
    end
  endfunction

  function automatic expect_c new_record(int index);
    expect_c item = new();
    item.channel = channel_number[index];
    item.ring = channel_ring[index];
    item.class_id = channel_class[index];
    return item;
  endfunction

  function automatic void start_session(int index, ref dlv_entry_t entry);
    int choice = pick(0, 3);
    entry.session_start = 1'b1;
    channel_session[index] = 1'b1;
    case (choice)
      0: channel_next[index] = longint'(pick(0, 1000));
      1: channel_next[index] = 64'h0000_0000_FFFF_FF00 + longint'(pick(0, 255));
      default: channel_next[index] = random64() >> 2;
    endcase
  endfunction

  function automatic void fill_common(int index, ref dlv_entry_t entry);
    entry = '0;
    entry.channel = CHANNEL_W'(channel_number[index]);
    entry.class_id = CLASS_W'(channel_class[index]);
    entry.dest_stream = channel_stream[index];
    entry.dest_ring = channel_ring_en[index];
    entry.ring = RING_W'(channel_ring[index]);
    entry.timestamp = random64();
    entry.line = line_e'(pick(0, 3));
    entry.port = (forced_port >= 0) ? PORT_W'(forced_port) : PORT_W'(pick(0, NUM_PORTS - 1));
    entry.flags = chance(70) ? 8'h00 : 8'(1 << pick(1, 2));
  endfunction

  // payload of one packet, its framing, and the number of messages it really holds
  function automatic void make_payload(ref byte unsigned payload[$], ref framing_t framing,
                                       output int messages, input int shape);
    bit tiny = (shape != SHAPE_MIXED);
    int first_offset;
    int width;
    int len_offset;
    int min_len;
    int max_len;
    int adder;
    int wanted;
    int starts[$];
    payload = {};
    framing = '0;
    messages = 0;
    framing.per_message = (shape == SHAPE_BURST || shape == SHAPE_SINGLE) ? 1'b1 : !chance(25);
    if (tiny) begin
      first_offset = pick(0, 12);
    end else if (chance(60)) begin
      first_offset = pick(0, 20);
    end else if (chance(75)) begin
      first_offset = pick(21, 80);
    end else begin
      first_offset = pick(81, 255);
    end
    framing.first_msg_offset = 8'(first_offset);
    for (int i = 0; i < first_offset; i++) begin
      payload.push_back(byte'($urandom));
    end
    width = pick(1, 2);
    framing.len_width = (width == 1) ? FIELD_1_BYTE : FIELD_2_BYTES;
    framing.len_big_endian = 1'($urandom);
    if (tiny || chance(60)) begin
      len_offset = pick(0, 3);
    end else if (chance(80)) begin
      len_offset = pick(4, 40);
    end else begin
      len_offset = pick(41, 255);
    end
    framing.len_offset = 8'(len_offset);
    min_len = len_offset + width;
    adder = chance(50) ? 0 : pick(0, min_len);
    framing.len_adder = 8'(adder);
    if (!framing.per_message) begin
      int length;
      if (chance(3)) begin
        length = 0;
      end else if (tiny) begin
        length = pick(1, 20);
      end else begin
        length = chance(80) ? pick(1, 60) : pick(61, 1500);
      end
      for (int i = 0; i < length; i++) begin
        payload.push_back(byte'($urandom));
      end
      if (payload.size() == 0) begin
        payload.push_back(byte'($urandom));
      end
      messages = (payload.size() > first_offset) ? 1 : 0;
      return;
    end
    if (shape == SHAPE_BURST || shape == SHAPE_SINGLE) begin
      max_len = HALF_BEAT;
    end else if (tiny) begin
      max_len = min_len + 12;
    end else if (chance(70)) begin
      max_len = min_len + 30;
    end else if (chance(85)) begin
      max_len = min_len + 200;
    end else begin
      max_len = min_len + 1500;
    end
    if (width == 1 && max_len > adder + 255) begin
      max_len = adder + 255;
    end
    unique case (shape)
      SHAPE_BURST:  wanted = pick(16, 40);
      SHAPE_SINGLE: wanted = 1;
      SHAPE_TINY:   wanted = pick(1, 2);
      default:      wanted = chance(80) ? pick(1, 4) : pick(5, 20);
    endcase
    for (int k = 0; k < wanted && max_len >= min_len; k++) begin
      int length = pick(min_len, max_len);
      int start = payload.size();
      int field = length - adder;
      if (start + length > 8900) begin
        break;
      end
      for (int i = 0; i < length; i++) begin
        payload.push_back(byte'($urandom));
      end
      if (width == 1) begin
        payload[start+len_offset] = byte'(field);
      end else if (framing.len_big_endian) begin
        payload[start+len_offset]   = byte'(field >> 8);
        payload[start+len_offset+1] = byte'(field);
      end else begin
        payload[start+len_offset]   = byte'(field);
        payload[start+len_offset+1] = byte'(field >> 8);
      end
      starts.push_back(start);
      messages++;
    end

    // a broken length field somewhere in the walk
    if (!tiny && messages > 0 && chance(8)) begin
      int victim = starts[pick(0, messages-1)];
      payload[victim+len_offset] = chance(50) ? 8'd0 : byte'($urandom);
      if (width == 2) begin
        payload[victim+len_offset+1] = chance(50) ? 8'd0 : byte'($urandom);
      end
    end
    if (!tiny && chance(50)) begin
      int trailer = pick(1, 100);
      for (int i = 0; i < trailer; i++) begin
        payload.push_back(byte'($urandom));
      end
    end
    if (payload.size() == 0) begin
      payload.push_back(byte'($urandom));
    end
  endfunction

  // session start and lost range records, both at seq
  function automatic void model_marker(int index, bit session_start, int flags, int line_port,
                                       longint unsigned seq, longint unsigned timestamp,
                                       longint unsigned count, ref expect_c records[$]);
    if (session_start) begin
      expect_c item = new_record(index);
      put_record(item, REC_SESSION_START, 0, channel_number[index], line_port, 0, seq, timestamp,
                 0);
      records.push_back(item);
    end
    if (count != 0) begin
      expect_c item = new_record(index);
      put_record(item, REC_LOST, flags, channel_number[index], line_port, 0, seq, timestamp, count);
      records.push_back(item);
    end
  endfunction

  // the walk as the specification states it
  function automatic void model_packet(int index, dlv_entry_t entry, byte unsigned payload[$],
                                       ref expect_c records[$]);
    int length = payload.size();
    int offset = entry.framing.first_msg_offset;
    int width = (entry.framing.len_width == FIELD_1_BYTE) ? 1 : 2;
    int len_offset = entry.framing.len_offset;
    int found = 0;
    int emitted = 0;
    int need = int'(entry.head_skip) + int'(entry.count);
    bit broken = 1'b0;
    int line_port = {entry.port, entry.line};
    while (found < need) begin
      int msg_len;
      if (entry.framing.per_message) begin
        int field_at = offset + len_offset;
        int field;
        if (field_at + width > length) begin
          broken = 1'b1;
          break;
        end
        if (width == 1) begin
          field = payload[field_at];
        end else if (entry.framing.len_big_endian) begin
          field = {payload[field_at], payload[field_at+1]};
        end else begin
          field = {payload[field_at+1], payload[field_at]};
        end
        msg_len = field + int'(entry.framing.len_adder);
        if (msg_len == 0 || msg_len < len_offset + width || offset + msg_len > length) begin
          broken = 1'b1;
          break;
        end
      end else begin
        msg_len = length - offset;
        if (msg_len <= 0) begin
          broken = 1'b1;
          break;
        end
      end
      if (found >= int'(entry.head_skip)) begin
        expect_c item = new_record(index);
        put_record(item, REC_MESSAGE, entry.flags, channel_number[index], line_port, msg_len,
                   entry.seq + longint'(emitted), entry.timestamp, 1);
        for (int i = 0; i < msg_len; i++) begin
          item.data.push_back(payload[offset+i]);
        end
        records.push_back(item);
        emitted++;
      end
      offset += msg_len;
      found++;
    end
    if (broken) begin
      expect_c item = new_record(index);
      put_record(item, REC_LOST, 8'(1 << FLAG_MALFORMED), channel_number[index], line_port, 0,
                 entry.seq + longint'(emitted), entry.timestamp,
                 longint'(int'(entry.count) - emitted));
      records.push_back(item);
    end
  endfunction

  // a packet entry, its payload at its port and its records
  function automatic dlv_entry_t make_packet(int index, int shape, int delay, int lost_pct,
                                             int trim_pct);
    dlv_entry_t entry;
    packet_c packet = new();
    expect_c records[$];
    framing_t framing;
    int messages;
    int skip;
    int count;
    int line_port;
    fill_common(index, entry);
    entry.kind = ITEM_PACKET;
    if (!channel_session[index] || chance(2)) begin
      start_session(index, entry);
    end
    make_payload(packet.payload, framing, messages, shape);
    entry.framing = framing;
    entry.payload_len = LEN_W'(packet.payload.size());
    skip = (messages > 1 && chance(trim_pct)) ? pick(0, messages - 1) : 0;
    count = messages - skip;
    if (count == 0 || (shape == SHAPE_MIXED && chance(6))) begin
      count += pick(1, 3);
    end
    if (shape == SHAPE_MIXED && chance(2)) begin
      count = 0;
    end
    entry.head_skip = COUNT_W'(skip);
    entry.count = SEQ_W'(count);
    if (chance(lost_pct)) begin
      entry.lost_before = chance(70) ? SEQ_W'(pick(1, 100)) : (random64() >> 24);
      entry.lost_flags  = chance(50) ? 8'h00 : 8'($urandom);
    end
    entry.seq = channel_next[index] + entry.lost_before;
    channel_next[index] = entry.seq + SEQ_W'(count);

    line_port = {entry.port, entry.line};
    model_marker(index, entry.session_start, entry.lost_flags, line_port,
                 entry.seq - entry.lost_before, entry.timestamp, entry.lost_before, records);
    if (count != 0) begin
      model_packet(index, entry, packet.payload, records);
    end

    entry.tag = port_next_tag[entry.port];
    port_next_tag[entry.port] += chance(10) ? TAG_W'(pick(2, 4)) : TAG_W'(1);
    packet.tag = entry.tag;
    packet.ready_cycle = cycle + longint'(delay);
    port_queue[entry.port].push_back(packet);
    expect_records(index, records, 1'b0);
    return entry;
  endfunction

  // a lost range or session start without payload
  function automatic dlv_entry_t make_marker(int index, int empty_pct);
    dlv_entry_t entry;
    expect_c records[$];
    int line_port;
    fill_common(index, entry);
    entry.kind = ITEM_MARKER;
    if (!channel_session[index] || chance(3)) begin
      start_session(index, entry);
    end
    if (entry.session_start && chance(30)) begin
      entry.count = '0;
    end else if (!entry.session_start && chance(empty_pct)) begin
      entry.count = '0;
    end else begin
      entry.count = chance(85) ? SEQ_W'(pick(1, 50)) : (random64() >> 20);
    end
    entry.seq = channel_next[index];
    channel_next[index] = entry.seq + entry.count;
    line_port = {entry.port, entry.line};
    model_marker(index, entry.session_start, entry.flags, line_port, entry.seq, entry.timestamp,
                 entry.count, records);
    expect_records(index, records, 1'b0);
    return entry;
  endfunction

  function automatic dlv_entry_t make_quiesce(int index);
    dlv_entry_t entry;
    expect_c records[$];
    fill_common(index, entry);
    entry.kind = ITEM_QUIESCE;
    channel_quiescing[index] = 1'b1;
    expect_records(index, records, 1'b1);
    return entry;
  endfunction

  function automatic rel_entry_t release_common(int index, elem_kind_e kind);
    rel_entry_t entry = '0;
    entry.elem_kind = kind;
    entry.channel = CHANNEL_W'(channel_number[index]);
    entry.class_id = CLASS_W'(channel_class[index]);
    entry.dest_stream = channel_stream[index];
    entry.dest_ring = channel_ring_en[index];
    entry.ring = RING_W'(channel_ring[index]);
    return entry;
  endfunction

  // a held packet, placed at or below the next sequence so that release trims it
  function automatic void release_packet(int index, int shape, bit trim = 1'b1);
    element_c element = new();
    expect_c records[$];
    framing_t framing;
    dlv_entry_t view;
    int messages;
    int skip;
    int count;
    longint unsigned next = channel_next[index];
    longint unsigned start = next;
    int choice = !trim ? 100 : trim_often ? pick(0, 29) : pick(0, 99);
    make_payload(element.payload, framing, messages, shape);
    skip  = (messages > 1 && chance(20)) ? pick(0, messages - 1) : 0;
    count = messages - skip;
    if (count == 0) count = pick(1, 2);
    if (choice < 15 && count > 1 && next > longint'(count)) begin
      start = next - longint'(pick(1, count - 1));
      trims_planned++;
    end else if (choice < 25 && next > longint'(count + 8)) begin
      start = next - longint'(count) - longint'(pick(0, 8));
      all_below_planned++;
    end
    element.entry = release_common(index, ELEM_HELD);
    element.entry.first_cell = next_cell;
    next_cell++;
    element.header = '0;
    element.header.channel = CHANNEL_W'(channel_number[index]);
    element.header.line = line_e'(pick(0, 3));
    element.header.port = PORT_W'(pick(0, NUM_PORTS - 1));
    element.header.flags = chance(70) ? 8'h00 : 8'(1 << pick(1, 2));
    element.header.seq = start;
    element.header.head_skip = COUNT_W'(skip);
    element.header.count = COUNT_W'(count);
    element.header.timestamp = random64();
    element.header.payload_len = LEN_W'(element.payload.size());
    element.header.framing = framing;

    // records after the trim
    view = '0;
    view.port = element.header.port;
    view.line = element.header.line;
    view.flags = element.header.flags;
    view.timestamp = element.header.timestamp;
    view.framing = framing;
    view.seq = start;
    view.head_skip = COUNT_W'(skip);
    view.count = SEQ_W'(count);
    if (start + longint'(count) > next) begin
      if (start < next) begin
        view.seq = next;
        view.head_skip = COUNT_W'(skip + int'(next - start));
        view.count = SEQ_W'(count - int'(next - start));
      end
      model_packet(index, view, element.payload, records);
      channel_next[index] = start + longint'(count);
    end

    // messages of a recovered packet that the trim drops leave RECOVERED
    if (start < next && element.header.flags[FLAG_RECOVERED]) begin
      cnt_fix_t correction = '0;
      correction.channel   = CHANNEL_W'(channel_number[index]);
      correction.recovered = COUNT_W'((start + longint'(count) > next) ? next - start : count);
      expect_fix[index].push_back(correction);
    end
    release_queue[index].push_back(element);
    expect_records(index, records, 1'b0);
  endfunction

  // a lost range, a session start, or both, carried by a gap record or a control element
  function automatic void release_marker(int index);
    element_c element = new();
    expect_c records[$];
    elem_record_t content = '0;
    int line_port;
    content.kind = ITEM_MARKER;
    content.line = line_e'(pick(0, 3));
    content.port = PORT_W'(pick(0, NUM_PORTS - 1));
    content.timestamp = random64();
    if (!channel_session[index] || chance(8)) begin
      dlv_entry_t unused;
      start_session(index, unused);
      content.session_start = 1'b1;
      content.count = chance(40) ? '0 : SEQ_W'(pick(1, 50));
    end else begin
      content.flags = chance(50) ? 8'h00 : 8'($urandom);
      content.count = chance(85) ? SEQ_W'(pick(1, 50)) : (random64() >> 20);
    end
    content.seq = channel_next[index];
    line_port   = {content.port, content.line};
    if (content.session_start) begin
      channel_next[index] = content.seq + content.count;
      model_marker(index, 1'b1, content.flags, line_port, content.seq, content.timestamp,
                   content.count, records);
    end else begin
      // a lost range placed below the next sequence leaves from there, and its part below
      // leaves LOST
      longint unsigned next = channel_next[index];
      longint unsigned from;
      longint unsigned upto;
      int choice = trim_often ? pick(0, 29) : pick(0, 99);
      if (choice < 15 && content.count > 1 && content.count <= 50 && next > content.count) begin
        content.seq = next - longint'(pick(1, int'(content.count) - 1));
        marker_trims_planned++;
      end else if (choice < 25 && next > content.count + 8) begin
        content.seq = next - content.count - longint'(pick(0, 8));
        marker_below_planned++;
      end
      upto = content.seq + content.count;
      from = (upto <= next) ? upto : ((content.seq < next) ? next : content.seq);
      if (from != content.seq) begin
        cnt_fix_t correction = '0;
        correction.channel = CHANNEL_W'(channel_number[index]);
        correction.lost = from - content.seq;
        expect_fix[index].push_back(correction);
      end
      if (upto > next) channel_next[index] = upto;
      model_marker(index, 1'b0, content.flags, line_port, from, content.timestamp, upto - from,
                   records);
    end
    element.entry = release_common(index, chance(50) ? ELEM_GAP : ELEM_CTRL);
    element.entry.content = content;
    release_queue[index].push_back(element);
    expect_records(index, records, 1'b0);
  endfunction

  // a quiesce that had to queue behind the channel's release queue
  function automatic void release_quiesce(int index);
    element_c element = new();
    expect_c records[$];
    element.entry = release_common(index, ELEM_CTRL);
    element.entry.content.kind = ITEM_QUIESCE;
    element.entry.content.timestamp = random64();
    channel_quiescing[index] = 1'b1;
    release_queue[index].push_back(element);
    expect_records(index, records, 1'b1);
  endfunction

  // the rows the reorder buffer reads out for a popped packet, realigned to byte 0
  function automatic void queue_rows(element_c element);
    int rows = (element.payload.size() + 63) / 64;
    for (int r = 0; r < rows; r++) begin
      relrow_c row = new();
      row.first_cell = element.entry.first_cell;
      row.header = element.header;
      row.last = (r == rows - 1);
      row.ready_cycle = cycle + relrow_delay;
      for (int i = 0; i < ROW_BYTES; i++) begin
        int at = 64 * r + i;
        row.data[8*i+:8] = (at < element.payload.size()) ? element.payload[at] : 8'($urandom);
      end
      relrow_queue.push_back(row);
    end
  endfunction

  // direct work of a release channel is counted until it has been driven
  function automatic void send_direct(int index, dlv_entry_t entry);
    unsent_direct[index]++;
    send_queue.push_back(entry);
  endfunction

  function automatic void configure_channel(int index);
    int choice = pick(0, 9);
    channel_class[index] = pick(0, NUM_CLASSES - 1);
    case (choice)
      0: begin
        channel_stream[index]  = 1'b0;
        channel_ring_en[index] = 1'b0;
      end
      1, 2: begin
        channel_stream[index]  = 1'b0;
        channel_ring_en[index] = 1'b1;
      end
      3, 4, 5: begin
        channel_stream[index]  = 1'b1;
        channel_ring_en[index] = 1'b0;
      end
      default: begin
        channel_stream[index]  = 1'b1;
        channel_ring_en[index] = 1'b1;
      end
    endcase
    channel_ring[index] = pick(0, NUM_RINGS - 1);
  endfunction

  // model state after a reset of the unit
  function automatic void clear_model();
    send_queue.delete();
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_queue[p].delete();
      port_row[p] = 0;
    end
    for (int out = 0; out < OUTPUTS; out++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        expect_queue[out][c].delete();
      end
      current[out] = null;
      current_beat[out] = 0;
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      pending[c] = 0;
    end
    for (int i = 0; i < CHANNELS; i++) begin
      channel_session[i]   = 1'b0;
      channel_quiescing[i] = 1'b0;
      release_queue[i].delete();
      unsent_direct[i] = 0;
      last_direct_cycle[i] = -100;
      for (int out = 0; out < OUTPUTS; out++) begin
        expect_channel[out][i].delete();
      end
      expect_fix[i].delete();
    end
    fix_fill = 0;
    fix_arrived = 1'b0;
    relrow_queue.delete();
    forced_pop = -1;
    latency_armed = 1'b0;
    sent_history.delete();
    sent_total = 0;
    share_fill = 0;
    share_head = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      share_count[c]   = 0;
      share_missing[c] = 0;
    end
  endfunction

  function automatic bit all_done();
    if (send_queue.size() != 0) return 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_queue[p].size() != 0) return 1'b0;
    end
    if (relrow_queue.size() != 0) return 1'b0;
    for (int i = 0; i < CHANNELS; i++) begin
      if (release_queue[i].size() != 0) return 1'b0;
      if (expect_fix[i].size() != 0) return 1'b0;
      for (int out = 0; out < OUTPUTS; out++) begin
        if (expect_channel[out][i].size() != 0) return 1'b0;
      end
    end
    for (int out = 0; out < OUTPUTS; out++) begin
      if (current[out] != null) return 1'b0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (expect_queue[out][c].size() != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // one beat taken by an output
  function automatic void check_beat(int out, logic [OUT_DATA_W-1:0] data,
                                     logic [OUT_KEEP_W-1:0] keep, logic last, int ring);
    expect_c item;
    int offset;
    int bytes;
    logic [OUT_KEEP_W-1:0] want_keep;
    if (current[out] == null) begin
      int channel = int'(data[31:16]);
      if (!channel_index.exists(channel)) begin
        $fatal(1, "output %0d: record of unknown channel %0d", out, channel);
      end
      if (channel_release[channel_index[channel]]) begin
        int index = channel_index[channel];
        if (expect_channel[out][index].size() == 0) begin
          $fatal(1, "output %0d: unexpected record of release channel %0d", out, channel);
        end
        if (expect_channel[out][index][0].token) begin
          $fatal(1, "output %0d: record of channel %0d passed its own quiesce", out, channel);
        end
        current[out] = expect_channel[out][index][0];
        current_beat[out] = 0;
      end
    end
    if (current[out] == null) begin
      int channel = int'(data[31:16]);
      int class_id;
      class_id = channel_class[channel_index[channel]];
      if (expect_queue[out][class_id].size() == 0) begin
        $fatal(1, "output %0d: unexpected record of channel %0d", out, channel);
      end
      item = expect_queue[out][class_id][0];
      if (item.token) begin
        $fatal(1, "output %0d: record of channel %0d passed a quiesce of channel %0d", out,
               channel, item.channel);
      end
      if (item.channel != channel) begin
        $fatal(1, "output %0d class %0d: channel %0d out of order, expected channel %0d", out,
               class_id, channel, item.channel);
      end
      current[out] = item;
      current_beat[out] = 0;
    end
    item   = current[out];
    offset = 64 * current_beat[out];
    bytes  = item.data.size() - offset;
    if (bytes > 64) bytes = 64;
    want_keep = (bytes == 64) ? '1 : ((64'd1 << bytes) - 1);
    if (keep !== want_keep) begin
      $fatal(1, "output %0d channel %0d beat %0d: keep %h, expected %h", out, item.channel,
             current_beat[out], keep, want_keep);
    end
    for (int i = 0; i < bytes; i++) begin
      if (data[8*i+:8] !== item.data[offset+i]) begin
        $fatal(1, "output %0d channel %0d beat %0d byte %0d: %h, expected %h (type %0d)", out,
               item.channel, current_beat[out], i, data[8*i+:8], item.data[offset+i], item.data[0]);
      end
    end
    if (last !== (offset + 64 >= item.data.size())) begin
      $fatal(1, "output %0d channel %0d beat %0d: last %b", out, item.channel, current_beat[out],
             last);
    end
    if (out == RING && ring != item.ring) begin
      $fatal(1, "ring output channel %0d: ring %0d, expected %0d", item.channel, ring, item.ring);
    end
    current_beat[out]++;
    if (last && item.by_channel) begin
      void'(expect_channel[out][item.index].pop_front());
      if (out == STREAM) release_records_checked++;
    end else if (last) begin
      void'(expect_queue[out][item.class_id].pop_front());
      if (item.entry_last) begin
        pending[item.class_id]--;
      end
    end
    if (last) begin
      current[out] = null;
      if (out == STREAM) begin
        records_checked++;
        if (item.data[0] == REC_MESSAGE) messages_checked++;
        if (item.data[0] == REC_LOST && item.data[1] == 8'(1 << FLAG_MALFORMED))
          malformed_checked++;
      end
    end
  endfunction

  function automatic void check_quiesce(int channel);
    int index;
    int class_id;
    if (!channel_index.exists(channel)) begin
      $fatal(1, "quiesce of unknown channel %0d", channel);
    end
    index = channel_index[channel];
    class_id = channel_class[index];
    if (channel_release[index]) begin
      for (int out = 0; out < OUTPUTS; out++) begin
        if (current[out] != null && current[out].channel == channel) begin
          $fatal(1, "quiesce of channel %0d inside one of its records", channel);
        end
        if (expect_channel[out][index].size() == 0 || !expect_channel[out][index][0].token) begin
          $fatal(1, "quiesce of channel %0d before its earlier records left output %0d", channel,
                 out);
        end
        void'(expect_channel[out][index].pop_front());
      end
      channel_quiescing[index] = 1'b0;
      configure_channel(index);
      quiesces_checked++;
      return;
    end
    for (int out = 0; out < OUTPUTS; out++) begin
      longint order;
      if (current[out] != null && current[out].class_id == class_id) begin
        $fatal(1, "quiesce of channel %0d inside a record", channel);
      end
      if (expect_queue[out][class_id].size() != 0) begin
        order = expect_queue[out][class_id][0].order;
        if (current[out] != null && current[out].order < order) begin
          $fatal(1, "quiesce of channel %0d before an earlier record left output %0d", channel,
                 out);
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (expect_queue[out][c].size() != 0 && expect_queue[out][c][0].order < order) begin
            $fatal(1, "quiesce of channel %0d before an earlier entry of class %0d left output %0d",
                   channel, c, out);
          end
        end
      end
      if (expect_queue[out][class_id].size() == 0 || !expect_queue[out][class_id][0].token
          || expect_queue[out][class_id][0].channel != channel) begin
        $fatal(1, "quiesce of channel %0d before its earlier records left output %0d", channel,
               out);
      end
      void'(expect_queue[out][class_id].pop_front());
    end
    pending[class_id]--;
    channel_quiescing[index] = 1'b0;
    configure_channel(index);
    quiesces_checked++;
  endfunction

  // a class keeps its minimum share while it stays backlogged
  function automatic void share_account(int class_id);
    bit [NUM_CLASSES-1:0] backlog;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      backlog[c] = (pending[c] >= BACKLOG_LEVEL);
    end
    if (share_fill == SHARE_SPAN) begin
      share_count[share_class_ring[share_head]]--;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (!share_backlog_ring[share_head][c]) share_missing[c]--;
      end
    end else begin
      share_fill++;
    end
    share_class_ring[share_head]   = class_id;
    share_backlog_ring[share_head] = backlog;
    share_count[class_id]++;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (!backlog[c]) share_missing[c]++;
    end
    share_head = (share_head + 1) % SHARE_SPAN;
    if (share_fill == SHARE_SPAN) begin
      int others = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (share_missing[c] == 0 && share_count[c] + SHARE_SLACK < int'(class_share[c])) begin
          $fatal(1, "class %0d got %0d of %0d beats with a share of %0d per 256", c,
                 share_count[c], SHARE_SPAN, class_share[c]);
        end
        if (c > 0) others += 3 * (int'(class_share[c]) + PIPE_ENTRIES);
      end
      if (share_missing[0] == 0 && share_count[0] + others < SHARE_SPAN) begin
        $fatal(1, "class 0 got only %0d of %0d beats while backlogged", share_count[0], SHARE_SPAN);
      end
      share_windows_checked++;
    end
  endfunction

  function automatic void dump_state();
    $display("send queue %0d", send_queue.size());
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (port_queue[p].size() != 0)
        $display(
            "port %0d: %0d packets, head tag %0d row %0d len %0d ready %0d, valid %b tag %0d",
            p,
            port_queue[p].size(),
            port_queue[p][0].tag,
            port_row[p],
            port_queue[p][0].payload.size(),
            port_queue[p][0].ready_cycle,
            port_valid[p],
            port_tag[p]
        );
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("class %0d: pending %0d, stream %0d ring %0d, dut head %b kind %0d port %0d tag %0d",
               c, pending[c], expect_queue[0][c].size(), expect_queue[1][c].size(),
               u_dut.head_valid[c], u_dut.head[c].kind, u_dut.head[c].port, u_dut.head[c].tag);
    end
    $display(
        "entry fifo %b, read fifo %b port %0d tag %0d len %0d, walk busy %b item %0d, cmd %b, beats %0d",
        u_dut.entry_valid, u_dut.read_valid, u_dut.read_req.port, u_dut.read_req.tag,
        u_dut.read_req.payload_len, u_dut.u_walk.busy_r, u_dut.u_walk.item, u_dut.cmd_valid,
        u_dut.beat_count);
    $display("wr_row %0d release %0d full %b, walk base %0d start %0d field_last %0d",
             u_dut.wr_row, u_dut.release_row, u_dut.window_full, u_dut.u_walk.base_r,
             u_dut.u_walk.start_r, u_dut.u_walk.field_last_byte_r);
  endfunction

  // internal events the random traffic should reach
  longint cover_unblock;
  longint cover_trimmed;
  longint cover_window_full;
  longint cover_boost;
  longint cover_ram_path;
  longint cover_no_destination;
  longint cover_quiesce_wait;
  longint cover_direct_wait;
  longint cover_release_wait;
  longint cover_trim_straddle;
  longint cover_trim_below;
  longint cover_marker_straddle;
  longint cover_marker_below;
  longint cover_marker_forward;
  longint cover_back_to_back;
  longint cover_release_quiesce;
  longint cross_checked;
  longint cover_arrive_leave;
  longint cover_direct_cancel;
  longint cover_popped_cancel;
  bit previous_cand_select;
  bit previous_direct_arrive;
  logic [CHANNEL_W-1:0] previous_direct_channel;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_walk.push && u_dut.u_walk.item == u_dut.u_walk.ITEM_UNBLOCK) cover_unblock++;
      if (u_dut.u_walk.skip) cover_trimmed++;
      if (u_dut.window_full) cover_window_full++;
      if (u_dut.u_sched.boosted != '0 && (u_dut.u_sched.boosted != u_dut.u_sched.eligible))
        cover_boost++;
      if (u_dut.g_class[0].u_queue.ram_read) cover_ram_path++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (u_dut.head_valid[c] && u_dut.head[c].kind == ITEM_QUIESCE && u_dut.u_sched.older_left[c])
          cover_quiesce_wait++;
      end
      if (u_dut.u_emit.beat && !u_dut.cmd.dest_stream && !u_dut.cmd.dest_ring)
        cover_no_destination++;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (u_dut.head_valid[c] && u_dut.head_wait[c]) cover_direct_wait++;
        if (u_dut.stage_valid[c] && u_dut.stage_waiting[c]) cover_release_wait++;
      end
      if (u_dut.cand_select && u_dut.u_relrow.all_below) cover_trim_below++;
      if (u_dut.cand_select && u_dut.u_relrow.straddle && !u_dut.u_relrow.all_below)
        cover_trim_straddle++;
      if (u_dut.cand_select && previous_cand_select) cover_back_to_back++;
      if (u_dut.u_relrow.write_valid_r && u_dut.u_relrow.write_marker_r) begin
        if (u_dut.u_relrow.mark_below) begin
          cover_marker_below++;
        end else if (u_dut.u_relrow.mark_straddle) begin
          cover_marker_straddle++;
        end
        if (u_dut.u_relrow.forward_valid_r
            && (u_dut.u_relrow.forward_channel_r == u_dut.u_relrow.write_channel_r))
          cover_marker_forward++;
      end
      if (u_dut.u_track.i_leave && !u_dut.u_track.i_leave_release && previous_direct_arrive
          && (u_dut.u_track.i_leave_channel == previous_direct_channel)
          && u_dut.u_track.popped_busy_nxt[previous_direct_channel])
        cover_arrive_leave++;
      if ((u_dut.u_track.direct_up & u_dut.u_track.direct_down) != '0) cover_direct_cancel++;
      if ((u_dut.u_track.popped_up & u_dut.u_track.popped_down) != '0) cover_popped_cancel++;
      previous_direct_arrive = u_dut.u_track.i_direct_arrive;
      previous_direct_channel = u_dut.u_track.i_direct_channel;
      previous_cand_select = u_dut.cand_select;
      if (u_dut.select_release && u_dut.selected_rel.elem_kind != ELEM_HELD
          && u_dut.selected_rel.content.kind == ITEM_QUIESCE)
        cover_release_quiesce++;
    end
  end

  // +trace prints every selection and every record as the next-sequence check sees it
  bit trace;
  initial trace = $test$plusargs("trace");

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (u_dut.select) begin
        $display(
            "%0d select rel %0d kind %0d ch %0d seq %0h count %0h skip %0d lost %0h start %0d",
            cycle, u_dut.select_release, u_dut.selected.entry.kind, u_dut.selected.entry.channel,
            u_dut.selected.entry.seq, u_dut.selected.entry.count, u_dut.selected.entry.head_skip,
            u_dut.selected.entry.lost_before, u_dut.selected.entry.session_start);
      end
      if (u_dut.u_emit.record_check) begin
        $display("%0d record ch %0d type %0d seq %0h count %0h expected %0h", cycle,
                 u_dut.u_emit.s1_channel, u_dut.u_emit.s1_record.rec_type,
                 u_dut.u_emit.s1_record.seq, u_dut.u_emit.s1_record.count,
                 u_dut.u_emit.expected_seq);
      end
      if (rel_valid) begin
        $display("%0d pop kind %0d ch %0d class %0d cell %0d", cycle, rel.elem_kind, rel.channel,
                 rel.class_id, rel.first_cell);
      end
    end
  end

  // the sequence below waits for the edge work to finish, so its own drives come last
  event edge_done;

  always @(posedge clk) begin
    clock_edge();
    ->edge_done;
  end

  task automatic step();
    @(edge_done);
  endtask

  // one clock edge: check what left, then drive the next inputs
  function automatic void clock_edge();
    cycle++;
    if (cycle > CYCLE_LIMIT) begin
      $fatal(1, "watchdog: cycle limit reached");
    end
    if (!rst_n) begin
      if (out_tvalid || dma_valid || port_ready != '0) begin
        $fatal(1, "transfer offered during reset");
      end
      clear_model();
      previous_tvalid = 1'b0;
      last_progress   = cycle;
    end else begin
      if (pop_first_cycle) begin
        pop_first_cycle = 1'b0;
        first_pop_taken = rel_valid && relrow_valid && relrow_ready;
      end
      if (latency_armed && out_tvalid) begin
        int latency = int'(cycle - latency_start);
        latency_armed = 1'b0;
        latency_runs++;
        if (latency > latency_worst) latency_worst = latency;
        if (latency > LATENCY_MAX) begin
          $fatal(1, "latency %0d cycles, limit %0d", latency, LATENCY_MAX);
        end
      end

      // stream protocol
      if (previous_tvalid && !previous_tready) begin
        if (!out_tvalid || out_tdata !== previous_tdata || out_tkeep !== previous_tkeep
            || out_tlast !== previous_tlast) begin
          $fatal(1, "stream beat changed before tready");
        end
      end
      previous_tvalid = out_tvalid;
      previous_tready = out_tready;
      previous_tdata  = out_tdata;
      previous_tkeep  = out_tkeep;
      previous_tlast  = out_tlast;

      if (quiesced_valid) begin
        check_quiesce(int'(quiesced_channel));
        last_progress = cycle;
      end

      // dfh_csr waits on the busy flag one cycle late, so it must cover a correction from the
      // cycle after its selection to the cycle it is sent
      fix_busy_history = {fix_busy_history[3:0], fix_busy};
      if (fix_valid && (fix_busy_history != '1)) begin
        $fatal(1, "correction for channel %0d sent with busy history %b", fix.channel,
               fix_busy_history);
      end
      if (u_dut.select_release && !release_staged) begin
        $fatal(1, "release selected with no element staged");
      end

      // corrections in the channel's release order, into a fifo that never overflows
      if (fix_arrived) fix_fill++;
      fix_arrived = fix_valid;
      if (fix_valid) begin
        int index = channel_index.exists(int'(fix.channel)) ? channel_index[int'(fix.channel)] : -1;
        if (index < 0 || expect_fix[index].size() == 0) begin
          $fatal(1, "correction for channel %0d, none expected", fix.channel);
        end
        if (fix !== expect_fix[index][0]) begin
          $fatal(1, "channel %0d correction lost %0d recovered %0d, expected %0d and %0d",
                 fix.channel, fix.lost, fix.recovered, expect_fix[index][0].lost,
                 expect_fix[index][0].recovered);
        end
        void'(expect_fix[index].pop_front());
        fixes_checked++;
      end
      if (fix_fill > FIX_DEPTH) begin
        $fatal(1, "%0d corrections in a fifo of %0d", fix_fill, FIX_DEPTH);
      end
      if (fix_fill > 0 && chance(fix_drain_pct)) fix_fill--;
      if (fix_fill > FIX_DEPTH - FIX_SLACK) fix_room_low++;
      if (out_tvalid && out_tready) begin
        if (rate_phase) begin
          if (rate_beats == 0) rate_first = cycle;
          rate_last = cycle;
          rate_beats++;
        end
        if (share_phase) begin
          share_account(
              channel_class[channel_index[current[STREAM] == null ? int'(out_tdata[31:16])
              : current[STREAM].channel]]);
        end
        check_beat(STREAM, out_tdata, out_tkeep, out_tlast, 0);
        stream_beats++;
        last_progress = cycle;
      end
      if (dma_valid && dma_ready) begin
        check_beat(RING, dma.data, dma.keep, dma.last, int'(dma.ring));
        ring_beats++;
        last_progress = cycle;
      end

      // stall against the entries sent two edges ago
      sent_history.push_back(sent_total);
      if (sent_history.size() > 3) void'(sent_history.pop_front());
      if (dlv_stall && !stall_seen) stall_rises++;
      stall_seen = dlv_stall;

      // the stall seen at an edge follows the entries taken up to two edges before
      if (stall_phase && sent_history.size() == 3) begin
        if (dlv_stall && sent_history[1] <= STALL_LEVEL) begin
          $fatal(1, "stall with only %0d entries sent", sent_history[1]);
        end
        if (!dlv_stall && sent_history[0] > STALL_LEVEL + PIPE_ENTRIES) begin
          $fatal(1, "no stall after %0d entries", sent_history[0]);
        end
      end
      if (stall_phase && dlv_stall) stall_cycles++;

      // with nothing leaving, the entries sent are the occupancy of the one class queue in use
      if (room_phase && sent_history.size() == 3) begin
        if (dlv_stall != (sent_history[1] > STALL_LEVEL)) begin
          $fatal(1, "stall %0d with %0d entries queued, expected above %0d", dlv_stall,
                 sent_history[1], STALL_LEVEL);
        end
      end
      if (room_phase && sent_total > QUEUE_DEPTH) begin
        $fatal(1, "%0d entries sent into a queue of %0d", sent_total, QUEUE_DEPTH);
      end
      if (room_phase && dlv_stall) stall_cycles++;

      // port rows
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (port_valid[p] && port_ready[p]) begin
          if (port_last[p]) begin
            void'(port_queue[p].pop_front());
            port_row[p] = 0;
          end else begin
            port_row[p]++;
          end
        end
      end
      if (dlv_valid) begin
        sent_total++;
        if (latency_armed && latency_start < 0) begin
          latency_start = cycle;
        end
      end
      if (!all_done() && !outputs_blocked && cycle - last_progress > IDLE_LIMIT) begin
        dump_state();
        $fatal(1, "watchdog: no output for %0d cycles", IDLE_LIMIT);
      end
    end

    // next entry
    if (!dlv_stall) begin
      skid_budget = skid_full ? SKID_MAX : pick(0, SKID_MAX);
    end
    if (send_queue.size() != 0 && chance(
            send_pct
        ) && rst_n && (!dlv_stall || skid_budget > 0)) begin
      dlv_entry_t entry = send_queue.pop_front();
      int index = channel_index[int'(entry.channel)];
      if (dlv_stall) skid_budget--;
      if (channel_release[index] && unsent_direct[index] > 0) begin
        unsent_direct[index]--;
        last_direct_cycle[index] = cycle;
        if (u_dut.u_track.popped_busy_nxt[entry.channel]) direct_during_flight++;
      end
      dlv_valid <= 1'b1;
      dlv <= entry;
    end else begin
      dlv_valid <= 1'b0;
      dlv <= dlv_entry_t'({$urandom, $urandom, $urandom});
    end

    // release engine, one pop a cycle
    rel_valid <= 1'b0;
    rel <= rel_entry_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    if (rst_n && release_on && (chance(pop_pct) || forced_pop >= 0)) begin
      int first = (forced_pop >= 0) ? forced_pop : pick(0, CHANNELS - 1);
      for (int k = 0; k < ((forced_pop >= 0) ? 1 : CHANNELS); k++) begin
        int index = (first + k) % CHANNELS;
        int channel = channel_number[index];
        if (release_queue[index].size() != 0 && unsent_direct[index] == 0
            && (eager_pop[index] ? (cycle > last_direct_cycle[index]) : (!direct_busy[channel]
            && cycle - last_direct_cycle[index] >= POP_GUARD))) begin
          element_c element = release_queue[index][0];
          if (!rel_room[element.entry.class_id] || (room_pick
              && !rel_room_before[element.entry.class_id])) begin
            room_refusals++;
            continue;
          end
          void'(release_queue[index].pop_front());
          rel_valid <= 1'b1;
          rel <= element.entry;
          pops++;
          if (element.entry.elem_kind == ELEM_HELD && !element.rows_queued) begin
            queue_rows(element);
          end
          forced_pop = -1;
          break;
        end
      end
    end

    // release rows keep valid and data until they are taken
    if (rst_n && relrow_valid && relrow_ready) begin
      void'(relrow_queue.pop_front());
      relrows_taken++;
      last_progress = cycle;
      if (backlog_phase) begin
        if (backlog_rows == 0) backlog_first = cycle;
        backlog_last = cycle;
        backlog_rows++;
      end
    end
    rel_room_before = rel_room;
    if (!(relrow_valid && !relrow_ready && rst_n)) begin
      if (rst_n && relrow_queue.size() != 0 && relrow_queue[0].ready_cycle <= cycle && chance(
              relrow_pct
          )) begin
        relrow_valid  <= 1'b1;
        relrow_cell   <= relrow_queue[0].first_cell;
        relrow_header <= relrow_queue[0].header;
        relrow_data   <= relrow_queue[0].data;
        relrow_last   <= relrow_queue[0].last;
      end else begin
        relrow_valid <= 1'b0;
        relrow_cell <= CELL_W'($urandom);
        relrow_header <= item_header_t'({
          $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
        });
        relrow_last <= 1'($urandom);
      end
    end

    // ports keep valid and data until they are taken
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit hold = port_valid[p] && !port_ready[p] && rst_n;
      if (!hold) begin
        if (rst_n && port_queue[p].size() != 0 && port_queue[p][0].ready_cycle <= cycle && chance(
                port_valid_pct
            )) begin
          packet_c packet = port_queue[p][0];
          logic [ROW_W-1:0] row;
          int rows = (packet.payload.size() + 63) / 64;
          for (int i = 0; i < ROW_BYTES; i++) begin
            int at = 64 * port_row[p] + i;
            row[8*i+:8] = (at < packet.payload.size()) ? packet.payload[at] : 8'($urandom);
          end
          port_valid[p] <= 1'b1;
          port_tag[p]   <= packet.tag;
          port_data[p]  <= row;
          port_last[p]  <= (port_row[p] == rows - 1);
        end else begin
          port_valid[p] <= 1'b0;
          port_tag[p] <= (rst_n && port_queue[p].size() != 0) ? port_queue[p][0].tag : TAG_W'($urandom);
          port_last[p] <= 1'($urandom);
        end
      end
    end

    // reset, released together with a new entry so that it arrives in the first cycle
    if (reset_cycles > 1) begin
      rst_n <= 1'b0;
      reset_cycles--;
    end else if (reset_cycles == 1) begin
      rst_n <= 1'b1;
      reset_cycles = 0;
      if (reset_pop) begin
        int index = pick_release_channel(-1);
        element_c element;
        reset_pop = 1'b0;
        release_marker(index);
        release_packet(index, SHAPE_TINY, 1'b0);
        element = release_queue[index].pop_front();
        rel_valid <= 1'b1;
        rel <= element.entry;
        pops++;
        // the packet's first row comes a cycle ahead of its entry, which is popped next
        queue_rows(release_queue[index][0]);
        release_queue[index][0].rows_queued = 1'b1;
        forced_pop = index;
        relrow_valid  <= 1'b1;
        relrow_cell   <= relrow_queue[0].first_cell;
        relrow_header <= relrow_queue[0].header;
        relrow_data   <= relrow_queue[0].data;
        relrow_last   <= relrow_queue[0].last;
        pop_first_cycle = 1'b1;
      end
      if (reset_entry) begin
        int index = pick(0, CHANNELS - 1);
        channel_stream[index] = 1'b1;
        dlv_valid <= 1'b1;
        dlv <= make_packet(index, SHAPE_TINY, 0, 0, 25);
      end
    end

    out_tready <= outputs_blocked ? 1'b0 : chance(tready_pct);
    fix_room   <= (fix_fill <= FIX_DEPTH - FIX_SLACK);
    dma_ready  <= outputs_blocked ? 1'b0 : chance(dma_ready_pct);
  endfunction

  task automatic run(int cycles);
    repeat (cycles) step();
  endtask

  task automatic drain();
    int guard = 0;
    while (!all_done()) begin
      step();
      guard++;
      if (guard > 200000) begin
        $fatal(1, "drain did not finish");
      end
    end
    run(20);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (pending[c] != 0) begin
        $fatal(1, "class %0d: %0d entries never finished", c, pending[c]);
      end
    end
  endtask

  function automatic int idle_channel();
    int index;
    for (int tries = 0; tries < 50; tries++) begin
      index = pick(0, CHANNELS - 1);
      if (!channel_quiescing[index]) return index;
    end
    return -1;
  endfunction

  function automatic int quiesces_open();
    int open = 0;
    for (int i = 0; i < CHANNELS; i++) begin
      if (channel_quiescing[i]) open++;
    end
    return open;
  endfunction

  // mixed traffic on every channel
  task automatic random_traffic(int entries, int lost_pct);
    int made = 0;
    while (made < entries) begin
      if (send_queue.size() < 3 && chance(60)) begin
        int index = idle_channel();
        if (index >= 0) begin
          int kind = pick(0, 99);
          int delay = chance(50) ? 0 : pick(0, 30);
          if (kind < 78) begin
            send_queue.push_back(
                make_packet(index, chance(40) ? SHAPE_TINY : SHAPE_MIXED, delay, lost_pct, 25));
          end else if (kind < 95) begin
            send_queue.push_back(make_marker(index, 5));
          end else if (quiesces_open() < QUIESCE_OPEN_MAX) begin
            send_queue.push_back(make_quiesce(index));
          end else begin
            send_queue.push_back(make_marker(index, 5));
          end
          made++;
        end
      end
      step();
    end
  endtask

  // a release channel appends while its release queue holds elements, and otherwise delivers
  // directly or starts a new run of release elements
  function automatic void release_step(int index, int lost_pct);
    if (release_queue[index].size() != 0 || chance(35)) begin
      int burst = (release_queue[index].size() != 0) ? 1 : pick(1, 5);
      for (int b = 0; b < burst; b++) begin
        int kind = pick(0, 99);
        if (!channel_session[index] || (kind >= 70 && kind < 95)) begin
          release_marker(index);
        end else if (kind < 70) begin
          release_packet(index, chance(40) ? SHAPE_TINY : SHAPE_MIXED);
        end else if (quiesces_open() < QUIESCE_OPEN_MAX) begin
          release_quiesce(index);
          break;
        end else begin
          release_marker(index);
        end
      end
    end else begin
      int kind = pick(0, 99);
      int delay = chance(50) ? 0 : pick(0, 30);
      if (kind < 78) begin
        send_direct(index, make_packet(
                    index, chance(40) ? SHAPE_TINY : SHAPE_MIXED, delay, lost_pct, 25));
      end else if (kind < 95 || quiesces_open() >= QUIESCE_OPEN_MAX) begin
        send_direct(index, make_marker(index, 5));
      end else begin
        send_direct(index, make_quiesce(index));
      end
    end
  endfunction

  // release channels beside plain ones
  task automatic release_traffic(int entries, int lost_pct);
    int made = 0;
    while (made < entries) begin
      if (send_queue.size() < 3 && chance(60)) begin
        int index = idle_channel();
        if (index >= 0) begin
          if (channel_release[index]) begin
            release_step(index, lost_pct);
          end else if (chance(85)) begin
            send_queue.push_back(make_packet(
                                 index,
                                 chance(
                                     40
                                 ) ? SHAPE_TINY : SHAPE_MIXED,
                                 chance(
                                     50
                                 ) ? 0 : pick(
                                     0, 30
                                 ),
                                 lost_pct,
                                 25
                                 ));
          end else begin
            send_queue.push_back(make_marker(index, 5));
          end
          made++;
        end
      end
      step();
    end
  endtask

  task automatic release_phase(int rounds);
    drain();
    for (int i = 0; i < CHANNELS; i++) begin
      channel_release[i] = (i % 3 != 2);
    end
    release_on = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      tready_pct = (round == 0) ? 100 : pick(20, 100);
      dma_ready_pct = (round == 0) ? 100 : pick(20, 100);
      port_valid_pct = (round == 0) ? 100 : pick(30, 100);
      send_pct = pick(30, 100);
      pop_pct = (round % 3 == 0) ? 100 : pick(20, 100);
      relrow_pct = (round % 3 == 0) ? 100 : pick(30, 100);
      fix_drain_pct = (round % 3 == 0) ? 100 : pick(5, 100);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_share[c] <= 8'(pick(0, 40));
      end
      release_traffic(600, 15);
    end
    drain();
    tready_pct = 100;
    dma_ready_pct = 100;
    fix_drain_pct = 100;
  endtask

  // Lost ranges and held packets of one channel below its next sequence, back to back, while
  // the correction fifo drains slowly. Each trims against the one before it.
  task automatic trim_trial();
    int index = pick_release_channel(-1);
    drain();
    eager_pop[index] = 1'b1;
    trim_often = 1'b1;
    pop_pct = 100;
    relrow_pct = 100;
    fix_drain_pct = pick(2, 30);
    if (!channel_session[index]) begin
      release_marker(index);
    end
    for (int n = 0; n < 40; n++) begin
      if (chance(50)) begin
        release_marker(index);
      end else begin
        release_packet(index, SHAPE_TINY);
      end
      if (chance(30)) step();
    end
    drain();
    trim_often = 1'b0;
    eager_pop[index] = 1'b0;
    fix_drain_pct = 100;
  endtask

  function automatic int pick_release_channel(int avoid);
    for (int tries = 0; tries < 100; tries++) begin
      int index = pick(0, CHANNELS - 1);
      if (channel_release[index] && index != avoid && !channel_quiescing[index]) return index;
    end
    $fatal(1, "no release channel free");
    return -1;
  endfunction

  // a release element popped behind a direct entry of its channel waits for it, and a later
  // direct entry waits for the element
  task automatic wait_rule_trial();
    int index = pick_release_channel(-1);
    drain();
    eager_pop[index] = 1'b1;
    if (!channel_session[index]) begin
      send_direct(index, make_marker(index, 0));
      drain();
    end
    send_direct(index, make_packet(index, SHAPE_TINY, pick(20, 60), 0, 0));
    release_marker(index);
    release_packet(index, SHAPE_TINY);
    while (release_queue[index].size() != 0) step();
    send_direct(index, make_packet(index, SHAPE_TINY, 0, 0, 0));
    drain();
    eager_pop[index] = 1'b0;
  endtask

  // A popped element waits for the direct entries ahead of it, and the entries sent after the
  // pop wait for the element. They arrive while the older ones leave, so a leave follows a
  // same-channel arrival by one cycle. Each round drains first, because the engine never pops
  // while a direct entry of the channel is outstanding.
  task automatic arrive_leave_trial();
    int index = pick_release_channel(-1);
    drain();
    pop_pct = 100;
    port_valid_pct = 100;
    send_pct = 100;
    eager_pop[index] = 1'b1;
    if (!channel_session[index]) begin
      send_direct(index, make_marker(index, 0));
      drain();
    end
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 6; n++) begin
        send_direct(index, make_packet(index, SHAPE_TINY, 0, 0, 0));
      end
      release_marker(index);
      while (release_queue[index].size() != 0) step();
      for (int n = 0; n < 6; n++) begin
        send_direct(index, make_packet(index, SHAPE_TINY, 0, 0, 0));
      end
      drain();
    end
    eager_pop[index] = 1'b0;
  endtask

  // a waiting element of a low class does not hold back the release of a high class
  task automatic cross_class_trial();
    int low = pick_release_channel(-1);
    int high = pick_release_channel(low);
    longint deadline;
    drain();
    channel_class[low]   = NUM_CLASSES - 1;
    channel_class[high]  = 0;
    channel_stream[high] = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_share[c] <= 8'd8;
    end
    pop_pct = 100;
    relrow_pct = 100;
    port_valid_pct = 100;
    send_pct = 100;
    if (!channel_session[low]) begin
      send_direct(low, make_marker(low, 0));
    end
    if (!channel_session[high]) begin
      send_direct(high, make_marker(high, 0));
    end
    drain();
    eager_pop[low] = 1'b1;
    send_direct(low, make_packet(low, SHAPE_TINY, CROSS_DELAY, 0, 0));
    deadline = cycle + CROSS_DELAY;
    release_marker(low);
    while (release_queue[low].size() != 0) step();
    run(4);
    for (int n = 0; n < 12; n++) begin
      if (n % 3 == 0) release_marker(high);
      else release_packet(high, SHAPE_TINY);
    end
    while (expect_channel[STREAM][high].size() != 0) begin
      step();
      if (cycle > deadline) begin
        $fatal(1, "release of class 0 held behind a waiting element of class %0d", NUM_CLASSES - 1);
      end
    end
    cross_checked++;
    drain();
    eager_pop[low] = 1'b0;
    configure_channel(low);
    configure_channel(high);
  endtask

  // single-row held packets from every class leave at close to one record a cycle
  task automatic release_rate_trial(int packets);
    int rate_pct;
    drain();
    tready_pct = 100;
    dma_ready_pct = 100;
    pop_pct = 100;
    relrow_pct = 100;
    for (int i = 0; i < CHANNELS; i++) begin
      if (channel_release[i]) begin
        channel_stream[i] = 1'b1;
        if (!channel_session[i]) begin
          release_marker(i);
        end
      end
    end
    drain();
    for (int n = 0; n < packets; n++) begin
      int index = pick_release_channel(-1);
      release_packet(index, SHAPE_SINGLE, 1'b0);
    end
    rate_phase = 1'b1;
    rate_beats = 0;
    drain();
    rate_phase = 1'b0;
    rate_pct   = int'(100 * rate_beats / (rate_last - rate_first + 1));
    $display("tb_dfh_out: release, %0d stream beats at %0d%% of cycles", rate_beats, rate_pct);
    if (rate_pct < MIN_RELEASE_PCT) begin
      $fatal(1, "release rate %0d%%, expected at least %0d%%", rate_pct, MIN_RELEASE_PCT);
    end
  endtask

  // Eight class-0 channels with a backlog of one-row packets. The stand-in engine pops only on
  // room in the pick cycle and the pop cycle, and the rows come RELROW_DELAY cycles after the
  // pop, so the staging room covers the whole round trip of the release path.
  task automatic backlog_rate_trial(int packets);
    bit saved_release[CHANNELS];
    logic [CLASS_W-1:0] saved_class[CHANNELS];
    int rate_pct;
    drain();
    tready_pct = 100;
    dma_ready_pct = 100;
    pop_pct = 100;
    relrow_pct = 100;
    for (int i = 0; i < CHANNELS; i++) begin
      saved_release[i] = channel_release[i];
      saved_class[i] = channel_class[i];
      channel_release[i] = (i < 8);
      if (i < 8) begin
        channel_class[i]  = '0;
        channel_stream[i] = 1'b1;
        if (!channel_session[i]) release_marker(i);
      end
    end
    drain();
    relrow_delay = RELROW_DELAY;
    room_pick = 1'b1;
    for (int n = 0; n < packets; n++) begin
      release_packet(n % 8, SHAPE_SINGLE, 1'b0);
    end
    backlog_phase = 1'b1;
    backlog_rows  = 0;
    drain();
    backlog_phase = 1'b0;
    relrow_delay = 0;
    room_pick = 1'b0;
    rate_pct = int'(100 * backlog_rows / (backlog_last - backlog_first + 1));
    $display("tb_dfh_out: class-0 backlog of eight channels, %0d rows at %0d%% of cycles",
             backlog_rows, rate_pct);
    if (backlog_rows != packets) begin
      $fatal(1, "backlog of %0d one-row packets gave %0d rows", packets, backlog_rows);
    end
    if (rate_pct < MIN_BACKLOG_PCT) begin
      $fatal(1, "release rows at %0d%% of cycles, expected at least %0d%%", rate_pct,
             MIN_BACKLOG_PCT);
    end
    for (int i = 0; i < CHANNELS; i++) begin
      channel_release[i] = saved_release[i];
      channel_class[i]   = saved_class[i];
    end
  endtask

  // reset in the middle of release traffic, then a pop and a row in the first cycle out of reset
  task automatic release_reset_trial();
    release_traffic(pick(50, 300), 15);
    reset_cycles = pick(2, 7);
    reset_entry  = 1'b0;
    reset_pop    = 1'b1;
    while (reset_cycles != 0) step();
    step();
    if (!first_pop_taken) begin
      $fatal(1, "release entry or row not taken in the first cycle after reset");
    end
    drain();
  endtask

  // entry arrival to first stream beat with the port already presenting
  task automatic latency_trials(int trials);
    tready_pct = 100;
    dma_ready_pct = 100;
    port_valid_pct = 100;
    for (int t = 0; t < trials; t++) begin
      int index = pick(0, CHANNELS - 1);
      dlv_entry_t entry;
      drain();
      channel_stream[index] = 1'b1;
      if (t % 3 == 0) begin
        entry = make_marker(index, 0);
      end else begin
        entry = make_packet(index, SHAPE_TINY, 0, 0, 0);
      end
      run(4);
      latency_armed = 1'b1;
      latency_start = -1;
      send_queue.push_back(entry);
      drain();
      if (latency_armed) begin
        $fatal(1, "latency trial saw no beat");
      end
    end
  endtask

  // small messages leave at one per cycle when nothing pushes back
  task automatic rate_trial(int shape, int packets);
    int rate_pct;
    drain();
    tready_pct = 100;
    dma_ready_pct = 100;
    port_valid_pct = 100;
    send_pct = 100;
    for (int i = 0; i < CHANNELS; i++) begin
      channel_stream[i] = 1'b1;
    end
    rate_phase = 1'b1;
    rate_beats = 0;
    for (int n = 0; n < packets; n++) begin
      int index = idle_channel();
      while (send_queue.size() > 8) step();
      if (index >= 0) begin
        forced_port = n % NUM_PORTS;
        send_queue.push_back(make_packet(index, shape, 0, 0, 0));
        forced_port = -1;
      end
    end
    drain();
    rate_phase = 1'b0;
    rate_pct   = int'(100 * rate_beats / (rate_last - rate_first + 1));
    $display("tb_dfh_out: shape %0d, %0d stream beats at %0d%% of cycles", shape, rate_beats,
             rate_pct);
    if (rate_pct < MIN_RATE_PCT) begin
      $fatal(1, "stream rate %0d%% for shape %0d, expected at least %0d%%", rate_pct, shape,
             MIN_RATE_PCT);
    end
  endtask

  // every class backlogged with one-beat markers
  task automatic share_trial(int cycles, bit strict);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      class_share[c] <= strict ? 8'd0 : 8'(pick(1, 60));
    end
    for (int i = 0; i < NUM_CLASSES; i++) begin
      channel_class[i]   = i;
      channel_stream[i]  = 1'b1;
      channel_ring_en[i] = 1'b0;
    end
    run(2);
    tready_pct  = pick(60, 100);
    share_phase = 1'b1;
    share_fill  = 0;
    share_head  = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      share_count[c]   = 0;
      share_missing[c] = 0;
    end
    for (int n = 0; n < cycles; n++) begin
      if (send_queue.size() < 2) begin
        int lowest = 0;
        for (int c = 1; c < NUM_CLASSES; c++) begin
          if (pending[c] < pending[lowest]) lowest = c;
        end
        if (pending[lowest] < BACKLOG_TARGET) begin
          send_queue.push_back(make_marker(lowest, 0));
        end
      end
      step();
    end
    share_phase = 1'b0;
    drain();
  endtask

  // the stall rises before the queue runs out of room for the skid
  task automatic stall_trial();
    int index = pick(0, CHANNELS - 1);
    drain();
    channel_stream[index] = 1'b1;
    channel_ring_en[index] = 1'b0;
    outputs_blocked = 1'b1;
    skid_full = 1'b1;
    send_pct = 100;
    run(4);
    sent_total = 0;
    sent_history.delete();
    stall_cycles = 0;
    stall_phase  = 1'b1;
    while (stall_cycles < 40) begin
      if (send_queue.size() < 2) begin
        send_queue.push_back(make_marker(index, 0));
      end
      step();
    end
    stall_phase = 1'b0;
    if (sent_total > 64 + PIPE_ENTRIES + SKID_MAX) begin
      $fatal(1, "stall let %0d entries in", sent_total);
    end
    skid_full = 1'b0;
    run(50);
    outputs_blocked = 1'b0;
    drain();
  endtask

  // The first entry of the class is a packet whose port holds its payload back, so nothing
  // leaves the queue and the stall can be checked against the exact occupancy.
  task automatic room_trial();
    int index = pick(0, CHANNELS - 1);
    dlv_entry_t head;
    drain();
    skid_full = 1'b1;
    send_pct = 100;
    head = make_packet(index, SHAPE_TINY, int'(CYCLE_LIMIT), 0, 0);
    send_queue.push_back(head);
    sent_total = 0;
    sent_history.delete();
    stall_cycles = 0;
    room_phase   = 1'b1;
    while (stall_cycles < 40) begin
      if (send_queue.size() < 2) begin
        send_queue.push_back(make_marker(index, 0));
      end
      step();
    end
    room_phase = 1'b0;
    skid_full = 1'b0;
    port_queue[head.port][0].ready_cycle = cycle;
    drain();
  endtask

  // reset in the middle of traffic, then an entry in the first cycle out of reset
  task automatic reset_trial();
    random_traffic(pick(20, 120), 20);
    reset_cycles = pick(2, 7);
    reset_entry  = 1'b1;
    while (reset_cycles != 0) step();
    step();
    if (sent_total != 1) begin
      $fatal(1, "entry not taken in the first cycle after reset");
    end
    drain();
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_dfh_out: seed %0d", seed);

    for (int i = 0; i < CHANNELS; i++) begin
      int number;
      do begin
        number = pick(0, NUM_CHANNELS - 1);
      end while (channel_index.exists(
          number
      ));
      channel_number[i] = number;
      channel_index[number] = i;
      configure_channel(i);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      port_next_tag[p] = TAG_W'($urandom);
    end
    cycle = 0;
    latency_worst = 0;
    skid_budget = 0;
    outputs_blocked = 1'b0;
    skid_full = 1'b0;
    forced_port = -1;
    stall_phase = 1'b0;
    room_phase = 1'b0;
    share_phase = 1'b0;
    release_on = 1'b0;
    reset_pop = 1'b0;
    pop_first_cycle = 1'b0;
    forced_pop = -1;
    pop_pct = 100;
    relrow_pct = 100;
    fix_drain_pct = 100;
    trim_often = 1'b0;
    next_cell = '0;
    for (int i = 0; i < CHANNELS; i++) begin
      channel_release[i] = 1'b0;
      eager_pop[i] = 1'b0;
    end
    clear_model();

    class_share = {8'd8, 8'd8, 8'd8, 8'd8};
    tready_pct = 100;
    dma_ready_pct = 100;
    port_valid_pct = 100;
    send_pct = 100;
    reset_cycles = 5;
    reset_entry = 1'b0;
    while (reset_cycles != 0) step();
    run(2);

    // smooth traffic first, then backpressure everywhere
    random_traffic(300, 10);
    drain();
    $display("tb_dfh_out: smooth traffic done at cycle %0d", cycle);

    for (int round = 0; round < 12; round++) begin
      tready_pct = pick(20, 100);
      dma_ready_pct = pick(20, 100);
      port_valid_pct = pick(30, 100);
      send_pct = pick(30, 100);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_share[c] <= 8'(pick(0, 40));
      end
      random_traffic(1200, 20);
    end
    drain();
    $display("tb_dfh_out: random traffic done at cycle %0d", cycle);

    latency_trials(30);
    $display("tb_dfh_out: latency worst %0d cycles over %0d trials", latency_worst, latency_runs);

    rate_trial(SHAPE_SINGLE, 400);
    rate_trial(SHAPE_BURST, 40);

    for (int round = 0; round < 2; round++) begin
      stall_trial();
      room_trial();
    end
    $display("tb_dfh_out: stall trials done, %0d rises", stall_rises);

    tready_pct = 80;
    dma_ready_pct = 80;
    port_valid_pct = 90;
    send_pct = 100;
    share_trial(20000, 1'b0);
    share_trial(8000, 1'b1);
    class_share = {8'd8, 8'd8, 8'd8, 8'd8};
    $display("tb_dfh_out: %0d share windows checked", share_windows_checked);

    for (int round = 0; round < 6; round++) begin
      tready_pct = pick(30, 100);
      dma_ready_pct = pick(30, 100);
      port_valid_pct = pick(50, 100);
      send_pct = pick(30, 100);
      reset_trial();
    end
    $display("tb_dfh_out: reset trials done at cycle %0d", cycle);

    random_traffic(200, 20);
    drain();

    // release stream beside direct delivery
    release_phase(10);
    for (int round = 0; round < 6; round++) begin
      trim_trial();
    end
    for (int round = 0; round < 4; round++) begin
      wait_rule_trial();
      arrive_leave_trial();
      cross_class_trial();
    end
    release_phase(4);
    release_rate_trial(600);
    backlog_rate_trial(800);
    for (int round = 0; round < 4; round++) begin
      tready_pct = pick(30, 100);
      dma_ready_pct = pick(30, 100);
      pop_pct = pick(30, 100);
      relrow_pct = pick(30, 100);
      release_reset_trial();
    end
    release_on = 1'b0;
    for (int i = 0; i < CHANNELS; i++) begin
      channel_release[i] = 1'b0;
    end
    $display(
        "tb_dfh_out: release done at cycle %0d, %0d pops, %0d rows, %0d release-channel records",
        cycle, pops, relrows_taken, release_records_checked);
    $display(
        "tb_dfh_out: cover direct wait %0d, release wait %0d, trim %0d (%0d planned), all below %0d (%0d planned), back to back %0d, release quiesce %0d, direct during flight %0d, room refusals %0d, cross class %0d, arrival then leave %0d",
        cover_direct_wait, cover_release_wait, cover_trim_straddle, trims_planned,
        cover_trim_below, all_below_planned, cover_back_to_back, cover_release_quiesce,
        direct_during_flight, room_refusals, cross_checked, cover_arrive_leave);
    $display("tb_dfh_out: cover same-channel arrival and leave, direct %0d, popped %0d",
             cover_direct_cancel, cover_popped_cancel);
    $display(
        "tb_dfh_out: cover marker trim %0d (%0d planned), marker below %0d (%0d planned), marker after marker %0d, %0d corrections, room low %0d cycles",
        cover_marker_straddle, marker_trims_planned, cover_marker_below, marker_below_planned,
        cover_marker_forward, fixes_checked, fix_room_low);
    if (cover_marker_straddle == 0 || cover_marker_below == 0 || cover_marker_forward == 0
        || fixes_checked == 0 || fix_room_low == 0) begin
      $fatal(1, "coverage hole in the release trim");
    end
    if (cover_direct_wait == 0 || cover_release_wait == 0 || cover_trim_straddle == 0
        || cover_trim_below == 0 || cover_back_to_back == 0 || cover_release_quiesce == 0
        || direct_during_flight == 0 || room_refusals == 0 || cross_checked == 0
        || cover_arrive_leave == 0) begin
      $fatal(1, "coverage hole in the release stream");
    end

    if (latency_runs == 0 || share_windows_checked == 0 || stall_rises == 0 || quiesces_checked == 0
        || malformed_checked == 0) begin
      $fatal(1, "coverage hole: latency %0d, share %0d, stall %0d, quiesce %0d, malformed %0d",
             latency_runs, share_windows_checked, stall_rises, quiesces_checked, malformed_checked);
    end
    $display(
        "tb_dfh_out: %0d records (%0d messages, %0d malformed), %0d stream beats, %0d ring beats, %0d quiesces",
        records_checked, messages_checked, malformed_checked, stream_beats, ring_beats,
        quiesces_checked);
    $display(
        "tb_dfh_out: cover unblock %0d, trimmed %0d, window full %0d, boost %0d, ram path %0d, no destination %0d, quiesce wait %0d",
        cover_unblock, cover_trimmed, cover_window_full, cover_boost, cover_ram_path,
        cover_no_destination, cover_quiesce_wait);
    if (cover_unblock == 0 || cover_trimmed == 0 || cover_window_full == 0 || cover_boost == 0
        || cover_ram_path == 0 || cover_no_destination == 0 || cover_quiesce_wait == 0) begin
      $fatal(1, "coverage hole in the unit's internal events");
    end
    $display("PASS tb_dfh_out");
    $finish;
  end

endmodule
