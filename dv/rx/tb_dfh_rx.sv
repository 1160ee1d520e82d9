module tb_dfh_rx;
  import dfh_pkg::*;

  localparam int FIFO_ROWS = RX_FIFO_ROWS;
  localparam int QUEUE_DEPTH = RX_DESC_DEPTH;
  localparam int SUM_LATENCY = 6;
  localparam int DLV_LATENCY = 3;
  localparam int MIN_FRAME = 60;
  localparam longint MAX_CYCLES = 2_000_000;
  localparam int STALL_LIMIT = 20_000;

  // frame kinds
  typedef enum int {
    KIND_GOOD,
    KIND_ZERO_UDP_CHECKSUM,
    KIND_BAD_UDP_CHECKSUM,
    KIND_BAD_IP_CHECKSUM,
    KIND_MORE_FRAGMENTS,
    KIND_FRAGMENT_OFFSET,
    KIND_NOT_UDP,
    KIND_NOT_IPV4,
    KIND_IP_VERSION,
    KIND_THIRD_TAG,
    KIND_RUNT,
    KIND_TRUNCATED,
    KIND_UDP_LENGTH,
    KIND_SHORT_TOTAL,
    KIND_BAD_IHL,
    KIND_EMPTY_PAYLOAD,
    KIND_OVERSIZE,
    KIND_FCS,
    KIND_COUNT
  } kind_e;

  // packet accepted by the model
  class packet_c;
    int tag;
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [15:0] dst_port;
    logic [63:0] timestamp;
    byte unsigned payload[$];
    longint last_cycle;
    bit check_latency;
    bit seen;
    // disposal
    bit decided;
    action_e action;
    longint decision_cycle;
    bit output_done;
    int rows;
  endclass

  // one cycle of stimulus
  typedef enum int {
    ITEM_BEAT,
    ITEM_IDLE,
    ITEM_RESET
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    logic [MAC_DATA_W-1:0] data;
    logic [MAC_KEEP_W-1:0] keep;
    bit last;
    bit user;
    int frame_id;
    int reset_cycles;
    int init_cycles;
  } item_t;

  // clock and time
  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  logic [63:0] ptp_base;
  logic [TIME_W-1:0] ptp_time;
  assign ptp_time = ptp_base + 64'(cycle) * 64'd3;

  // dut
  logic rst_n;
  logic init_done;
  logic rx_tvalid;
  logic [MAC_DATA_W-1:0] rx_tdata;
  logic [MAC_KEEP_W-1:0] rx_tkeep;
  logic rx_tlast;
  logic rx_tuser;
  logic sum_valid;
  logic sum_ready;
  pkt_summary_t sum;
  logic dec_valid;
  port_decision_t dec;
  logic dlv_valid;
  logic dlv_ready;
  logic [TAG_W-1:0] dlv_tag;
  logic [ROW_W-1:0] dlv_data;
  logic dlv_last;
  logic hold_valid;
  logic hold_ready;
  logic [TAG_W-1:0] hold_tag;
  logic [ROW_W-1:0] hold_data;
  logic hold_last;
  logic [NUM_PORT_COUNTERS-1:0] cnt_inc;
  logic test_mode;
  logic clk_en;
  logic wake;
  logic busy;

  dfh_rx u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_init_done  (init_done),
      .i_test_mode  (test_mode),
      .i_clk_en     (clk_en),
      .o_wake       (wake),
      .o_busy       (busy),
      .i_ptp_time_ns(ptp_time),
      .i_rx_tvalid  (rx_tvalid),
      .i_rx_tdata   (rx_tdata),
      .i_rx_tkeep   (rx_tkeep),
      .i_rx_tlast   (rx_tlast),
      .i_rx_tuser   (rx_tuser),
      .o_sum_valid  (sum_valid),
      .i_sum_ready  (sum_ready),
      .o_sum        (sum),
      .i_dec_valid  (dec_valid),
      .i_dec        (dec),
      .o_dlv_valid  (dlv_valid),
      .i_dlv_ready  (dlv_ready),
      .o_dlv_tag    (dlv_tag),
      .o_dlv_data   (dlv_data),
      .o_dlv_last   (dlv_last),
      .o_hold_valid (hold_valid),
      .i_hold_ready (hold_ready),
      .o_hold_tag   (hold_tag),
      .o_hold_data  (hold_data),
      .o_hold_last  (hold_last),
      .o_cnt_inc    (cnt_inc)
  );

  // test controls
  int sum_ready_pct = 100;
  int dlv_ready_pct = 100;
  int hold_ready_pct = 100;
  int decision_delay_max = 8;
  int deliver_pct = 50;
  int hold_pct = 20;
  bit hold_decisions = 1'b0;
  bit stall_watch = 1'b0;
  int sum_stall_permille = 0;
  int sum_stall_left = 0;

  // clock enable as the power manager drives it: raised gate_delay cycles after a wake, held
  // while busy, and lowered after gate_idle quiet cycles; a negative gate_idle never lowers it
  int gate_idle = -1;
  int gate_delay = 0;
  bit gate_forced_off = 1'b0;
  bit wake_history[$];
  int quiet_cycles = 0;
  int gated_cycles = 0;
  int gate_wakes = 0;
  bit clk_en_seen = 1'b1;

  // stimulus and model state
  item_t items[$];
  int frame_reserved_rows[int];
  int inflight_rows = 0;
  int inflight_packets = 0;
  int live_rows = 0;
  packet_c live[$];
  packet_c expected_sums[$];
  packet_c pending_decisions[$];
  longint decision_due[$];
  packet_c expected_out[$];
  int out_row_index = 0;
  int next_tag = 0;
  longint last_decision_due = 0;
  longint last_progress = 0;

  // frame being received, as the dut sees it
  byte unsigned rx_bytes[$];
  bit rx_in_frame = 1'b0;
  bit rx_init_low;
  logic [63:0] rx_timestamp;
  int reset_left = 0;
  int init_left = 0;

  // outcome of every frame in order, matched against the verdict stage to locate a fault early
  int frame_outcomes[$];

  // counter events of the current reset epoch
  longint event_cycle[$];
  int event_index[$];
  longint dut_counts[NUM_PORT_COUNTERS];
  longint run_counts[NUM_PORT_COUNTERS];
  int summaries_checked = 0;
  int rows_checked = 0;
  int sum_latency_checks = 0;
  int dlv_latency_checks = 0;
  longint sum_latency_max = 0;
  longint dlv_latency_max = 0;
  int overflow_expected = 0;

  // byte helpers
  function automatic int get8(ref byte unsigned frame[$], input int offset);
    return (offset < frame.size()) ? int'(frame[offset]) : 0;
  endfunction

  function automatic int get16(ref byte unsigned frame[$], input int offset);
    return (get8(frame, offset) << 8) | get8(frame, offset + 1);
  endfunction

  function automatic void put16(ref byte unsigned frame[$], input int offset, input int value);
    frame[offset]   = 8'(value >> 8);
    frame[offset+1] = 8'(value);
  endfunction

  function automatic int ones_sum(ref byte unsigned frame[$], input int first, input int last);
    longint total = 0;
    for (int offset = first; offset < last; offset += 2) begin
      total += (get8(frame, offset) << 8) | ((offset + 1 < last) ? get8(frame, offset + 1) : 0);
    end
    while (total > 'hFFFF) total = (total & 'hFFFF) + (total >> 16);
    return int'(total);
  endfunction

  function automatic int add16(input int a, input int b);
    int total = a + b;
    while (total > 'hFFFF) total = (total & 'hFFFF) + (total >> 16);
    return total;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  // reference classifier, written from the acceptance rules
  function automatic int classify(ref byte unsigned frame[$], input bit fcs_bad, input bit init_low,
                                  output packet_c pkt);
    int vlans;
    int l3;
    int ethertype;
    int ihl;
    int total;
    int udp;
    int udp_len;
    int flags;
    int sum;
    pkt = null;
    if (init_low) return PORT_CNT_INIT_DISCARD;
    if (fcs_bad) return PORT_CNT_FCS;
    vlans = 0;
    if (get16(frame, 12) == 'h8100 || get16(frame, 12) == 'h88A8) begin
      vlans = 1;
      if (get16(frame, 16) == 'h8100 || get16(frame, 16) == 'h88A8) vlans = 2;
    end
    l3 = 14 + 4 * vlans;
    ethertype = get16(frame, 12 + 4 * vlans);
    if (ethertype != 'h0800 || (get8(frame, l3) >> 4) != 4 || get8(frame, l3 + 9) != 17) begin
      return PORT_CNT_NOT_UDP;
    end
    ihl = get8(frame, l3) & 'hF;
    total = get16(frame, l3 + 2);
    udp = l3 + 4 * ihl;
    udp_len = get16(frame, udp + 4);
    if (frame.size() < MIN_FRAME || ihl < 5 || total < 4 * ihl + 8 || frame.size() < l3 + total
        || udp_len != total - 4 * ihl || udp_len - 8 < 1 || udp_len - 8 > MAX_PAYLOAD_BYTES) begin
      return PORT_CNT_LENGTH;
    end
    flags = get16(frame, l3 + 6);
    if ((flags & 'h2000) != 0 || (flags & 'h1FFF) != 0) return PORT_CNT_FRAGMENT;
    if (ones_sum(frame, l3, l3 + 4 * ihl) != 'hFFFF) return PORT_CNT_IP_CHECKSUM;
    if (get16(frame, udp + 6) != 0) begin
      sum = ones_sum(frame, l3 + 12, l3 + 20);
      sum = add16(sum, 17);
      sum = add16(sum, udp_len);
      sum = add16(sum, ones_sum(frame, udp, l3 + total));
      if (sum != 'hFFFF) return PORT_CNT_UDP_CHECKSUM;
    end
    pkt = new();
    pkt.src_ip = {
      8'(get8(frame, l3 + 12)),
      8'(get8(frame, l3 + 13)),
      8'(get8(frame, l3 + 14)),
      8'(get8(frame, l3 + 15))
    };
    pkt.dst_ip = {
      8'(get8(frame, l3 + 16)),
      8'(get8(frame, l3 + 17)),
      8'(get8(frame, l3 + 18)),
      8'(get8(frame, l3 + 19))
    };
    pkt.dst_port = 16'(get16(frame, udp + 2));
    for (int offset = udp + 8; offset < l3 + total; offset++) pkt.payload.push_back(frame[offset]);
    pkt.rows = (pkt.payload.size() + ROW_BYTES - 1) / ROW_BYTES;
    return -1;
  endfunction

  // frame builder
  function automatic void build_frame(input kind_e kind, input int vlans, input int ihl,
                                      input int payload_len, input int pad_extra,
                                      output byte unsigned frame[$]);
    int l3;
    int udp;
    int total;
    int sum;
    frame.delete();
    for (int i = 0; i < 12; i++) frame.push_back(8'($urandom));
    for (int tag = 0; tag < vlans; tag++) begin
      frame.push_back($urandom_range(0, 1) ? 8'h81 : 8'h88);
      frame.push_back(frame[frame.size()-1] == 8'h81 ? 8'h00 : 8'hA8);
      frame.push_back(8'($urandom));
      frame.push_back(8'($urandom));
    end
    if (kind == KIND_THIRD_TAG) begin
      frame.push_back(8'h81);
      frame.push_back(8'h00);
      frame.push_back(8'($urandom));
      frame.push_back(8'($urandom));
    end
    frame.push_back(kind == KIND_NOT_IPV4 ? 8'h86 : 8'h08);
    frame.push_back(kind == KIND_NOT_IPV4 ? 8'hDD : 8'h00);
    l3 = frame.size();
    total = 4 * ihl + 8 + payload_len;

    // ipv4 header
    frame.push_back(8'(((kind == KIND_IP_VERSION) ? 6 : 4) << 4 | ihl));
    frame.push_back(8'($urandom));
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    frame.push_back(8'($urandom));
    frame.push_back(8'($urandom));
    frame.push_back($urandom_range(0, 1) ? 8'h40 : 8'h00);
    frame.push_back(8'h00);
    frame.push_back(8'($urandom_range(1, 255)));
    frame.push_back(kind == KIND_NOT_UDP ? 8'(($urandom_range(0, 1)) ? 6 : 1) : 8'd17);
    frame.push_back(8'h00);
    frame.push_back(8'h00);
    for (int i = 0; i < 8 + 4 * (ihl - 5); i++) frame.push_back(8'($urandom));
    udp = frame.size();

    // udp header and payload
    for (int i = 0; i < 8; i++) frame.push_back(8'($urandom));
    for (int i = 0; i < payload_len; i++) frame.push_back(8'($urandom));
    put16(frame, udp + 4, 8 + payload_len);
    put16(frame, udp + 6, 0);

    case (kind)
      KIND_MORE_FRAGMENTS: frame[l3+6] = frame[l3+6] | 8'h20;
      KIND_FRAGMENT_OFFSET: put16(frame, l3 + 6, rand_range(1, 'h1FFF));
      KIND_UDP_LENGTH: put16(frame, udp + 4, 8 + payload_len + ($urandom_range(0, 1) ? 1 : -1));
      KIND_SHORT_TOTAL: total = 4 * ihl + rand_range(0, 7);
      KIND_EMPTY_PAYLOAD: begin
        total = 4 * ihl + 8;
        put16(frame, udp + 4, 8);
      end
      default: ;
    endcase
    put16(frame, l3 + 2, total);

    // checksums
    if (kind != KIND_ZERO_UDP_CHECKSUM) begin
      sum = ones_sum(frame, l3 + 12, l3 + 20);
      sum = add16(sum, 17);
      sum = add16(sum, get16(frame, udp + 4));
      sum = add16(sum, ones_sum(frame, udp, udp + 8 + payload_len));
      sum = (~sum) & 'hFFFF;
      put16(frame, udp + 6, sum == 0 ? 'hFFFF : sum);
    end
    if (kind == KIND_BAD_UDP_CHECKSUM) begin
      put16(frame, udp + 6, add16(get16(frame, udp + 6), rand_range(1, 'hFFFE)));
      if (get16(frame, udp + 6) == 0) put16(frame, udp + 6, 1);
    end
    put16(frame, l3 + 10, (~ones_sum(frame, l3, l3 + 4 * ihl)) & 'hFFFF);
    if (kind == KIND_BAD_IP_CHECKSUM) frame[l3+10] = frame[l3+10] ^ 8'(1 << $urandom_range(0, 7));
    if (kind == KIND_BAD_IHL) frame[l3] = 8'h40 | 8'($urandom_range(0, 4));

    // length faults after the checksums
    if (kind == KIND_TRUNCATED) begin
      int keep_bytes = rand_range(l3 + 20, frame.size() - 1);
      while (frame.size() > keep_bytes) void'(frame.pop_back());
    end
    if (kind == KIND_SHORT_TOTAL || kind == KIND_EMPTY_PAYLOAD) begin
      while (frame.size() > l3 + total && frame.size() > udp + 8) void'(frame.pop_back());
    end

    // padding
    if (kind != KIND_RUNT) begin
      while (frame.size() < MIN_FRAME) frame.push_back(8'($urandom));
      for (int i = 0; i < pad_extra; i++) frame.push_back(8'($urandom));
    end else begin
      int keep_bytes = rand_range(1, MIN_FRAME - 1);
      while (frame.size() > keep_bytes) void'(frame.pop_back());
      while (frame.size() < keep_bytes) frame.push_back(8'($urandom));
    end
  endfunction

  function automatic int random_payload_len();
    int pick = $urandom_range(0, 99);
    if (pick < 55) return rand_range(1, 64);
    if (pick < 85) return rand_range(65, 600);
    if (pick < 97) return rand_range(601, 3000);
    return rand_range(3001, MAX_PAYLOAD_BYTES);
  endfunction

  function automatic kind_e random_kind();
    int pick = $urandom_range(0, 99);
    if (pick < 55) return KIND_GOOD;
    if (pick < 62) return KIND_ZERO_UDP_CHECKSUM;
    return kind_e'($urandom_range(KIND_BAD_UDP_CHECKSUM, KIND_COUNT - 1));
  endfunction

  // stimulus queue
  int next_frame_id = 0;

  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  // enqueue one frame, waiting for fifo room when the model expects it to be kept
  task automatic send(input kind_e kind, input int vlans, input int ihl, input int payload_len,
                      input int pad_extra, input int gap_pct, input int gap_after,
                      input bit gate = 1'b1, input int reset_beat = -1);
    byte unsigned frame[$];
    packet_c pkt;
    int result;
    int beats;
    int id;
    build_frame(kind, vlans, ihl, payload_len, pad_extra, frame);
    result = classify(frame, kind == KIND_FCS, 1'b0, pkt);
    id = next_frame_id++;
    if (result < 0 && gate) begin
      while (live_rows + inflight_rows + pkt.rows > FIFO_ROWS
             || live.size() + inflight_packets + 1 > QUEUE_DEPTH) begin
        if (stall_watch) begin
          $display(
              "live %0d rows %0d, in flight %0d rows %0d, summaries %0d, decisions %0d, out %0d",
              live.size(), live_rows, inflight_packets, inflight_rows, expected_sums.size(),
              pending_decisions.size(), expected_out.size());
          $fatal(1, "throughput phase waited for fifo room");
        end
        @(negedge clk);
      end
      frame_reserved_rows[id] = pkt.rows;
      inflight_rows += pkt.rows;
      inflight_packets++;
    end
    beats = (frame.size() + MAC_KEEP_W - 1) / MAC_KEEP_W;
    for (int beat = 0; beat < beats; beat++) begin
      item_t item;
      if (beat == reset_beat) begin
        item = '{
            kind: ITEM_RESET,
            frame_id: id,
            reset_cycles: rand_range(1, 4),
            init_cycles: rand_range(10, 60),
            default: '0
        };
        items.push_back(item);
      end
      item = '{kind: ITEM_BEAT, frame_id: id, default: '0};
      for (int lane = 0; lane < MAC_KEEP_W; lane++) begin
        int offset = beat * MAC_KEEP_W + lane;
        if (offset < frame.size()) begin
          item.data[8*lane+:8] = frame[offset];
          item.keep[lane] = 1'b1;
        end else begin
          item.data[8*lane+:8] = 8'($urandom);
        end
      end
      item.last = (beat == beats - 1);
      item.user = item.last ? (kind == KIND_FCS) : 1'($urandom);
      items.push_back(item);
      if (!item.last && $urandom_range(0, 99) < gap_pct) begin
        repeat ($urandom_range(1, 3)) items.push_back('{kind: ITEM_IDLE, default: '0});
      end
    end
    repeat (gap_after) items.push_back('{kind: ITEM_IDLE, default: '0});
    while (items.size() > 64) @(negedge clk);
  endtask

  task automatic send_random(input int gap_pct, input int gap_max);
    kind_e kind = random_kind();
    int payload_len = random_payload_len();
    if (kind == KIND_OVERSIZE) payload_len = rand_range(MAX_PAYLOAD_BYTES + 1, 9100);
    send(kind, rand_range(0, 2), ($urandom_range(0, 3) == 0) ? rand_range(6, 15) : 5, payload_len,
         ($urandom_range(0, 3) == 0) ? rand_range(0, 40) : 0, gap_pct,
         (gap_max == 0) ? 0 : rand_range(0, gap_max));
  endtask

  task automatic send_min(input int gap_after);
    send(KIND_GOOD, 0, 5, 18, 0, 0, gap_after);
  endtask

  function automatic bit quiet();
    return items.size() == 0 && expected_sums.size() == 0 && pending_decisions.size() == 0
        && expected_out.size() == 0 && live.size() == 0 && !rx_in_frame;
  endfunction

  task automatic wait_quiet();
    while (!quiet()) @(negedge clk);
    wait_cycles(20);
  endtask

  // counters of one reset epoch
  task automatic check_counters(input bit exact, input longint cut_cycle);
    for (int index = 0; index < NUM_PORT_COUNTERS; index++) begin
      longint low = 0;
      longint high = 0;
      for (int event_number = 0; event_number < event_index.size(); event_number++) begin
        if (event_index[event_number] == index) begin
          high++;
          if (exact || event_cycle[event_number] + 8 <= cut_cycle) low++;
        end
      end
      if (dut_counts[index] < low || dut_counts[index] > high) begin
        $fatal(1, "counter %0d: dut %0d, model %0d to %0d", index, dut_counts[index], low, high);
      end
      run_counts[index] += dut_counts[index];
      dut_counts[index] = 0;
    end
    event_cycle.delete();
    event_index.delete();
  endtask

  function automatic void add_event(input int index);
    event_cycle.push_back(cycle);
    event_index.push_back(index);
  endfunction

  // model reset, at the cycle the dut enters reset
  task automatic model_reset();
    check_counters(1'b0, cycle);
    expected_sums.delete();
    pending_decisions.delete();
    decision_due.delete();
    expected_out.delete();
    live.delete();
    live_rows = 0;
    inflight_rows = 0;
    inflight_packets = 0;
    frame_reserved_rows.delete();
    out_row_index = 0;
    next_tag = 0;
    rx_in_frame = 1'b0;
    rx_bytes.delete();
    frame_outcomes.delete();
  endtask

  // a completed frame as the dut received it
  task automatic frame_done(input int frame_id, input bit fcs_bad);
    packet_c pkt;
    int result;
    result = classify(rx_bytes, fcs_bad, rx_init_low, pkt);
    if (frame_reserved_rows.exists(frame_id)) begin
      inflight_rows -= frame_reserved_rows[frame_id];
      inflight_packets--;
      frame_reserved_rows.delete(frame_id);
    end
    if (result < 0 && (live_rows + pkt.rows > FIFO_ROWS || live.size() >= QUEUE_DEPTH)) begin
      result = PORT_CNT_OVERFLOW;
      overflow_expected++;
    end
    add_event(PORT_CNT_FRAMES);
    frame_outcomes.push_back(result);
    if (result >= 0) begin
      add_event(result);
    end else begin
      pkt.tag = next_tag;
      next_tag = (next_tag + 1) % 256;
      pkt.timestamp = rx_timestamp;
      pkt.last_cycle = cycle;
      pkt.check_latency = (expected_sums.size() == 0);
      expected_sums.push_back(pkt);
      live.push_back(pkt);
      live_rows += pkt.rows;
    end
    rx_bytes.delete();
  endtask

  // everything that happens on a clock edge is decided here, at the falling edge before it
  always @(negedge clk) begin
    item_t item;
    bit have_item;

    // counters seen this cycle
    for (int index = 0; index < NUM_PORT_COUNTERS; index++) begin
      if (cnt_inc[index]) dut_counts[index]++;
    end

    // reset and initialization
    if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) rst_n = 1'b1;
    end else if (init_left > 0) begin
      init_left--;
      if (init_left == 0) init_done = 1'b1;
    end

    // stimulus
    rx_tvalid <= 1'b0;
    rx_tdata  <= {$urandom, $urandom, $urandom, $urandom};
    rx_tkeep  <= 16'($urandom);
    rx_tlast  <= 1'($urandom);
    rx_tuser  <= 1'($urandom);
    have_item = 1'b0;
    if (items.size() > 0 && items[0].kind == ITEM_RESET) begin
      item = items.pop_front();
      rst_n = 1'b0;
      init_done = 1'b0;
      reset_left = item.reset_cycles;
      init_left = item.init_cycles;
      model_reset();
    end
    if (items.size() > 0) begin
      item = items.pop_front();
      have_item = 1'b1;
    end
    if (have_item && item.kind == ITEM_BEAT) begin
      rx_tvalid <= 1'b1;
      rx_tdata  <= item.data;
      rx_tkeep  <= item.keep;
      rx_tlast  <= item.last;
      rx_tuser  <= item.user;
      if (reset_left == 0) begin
        if (!rx_in_frame) begin
          rx_in_frame  = 1'b1;
          rx_init_low  = !init_done;
          rx_timestamp = ptp_time;
        end
        for (int lane = 0; lane < MAC_KEEP_W; lane++) begin
          if (item.keep[lane]) rx_bytes.push_back(item.data[8*lane+:8]);
        end
        if (item.last) begin
          rx_in_frame = 1'b0;
          frame_done(item.frame_id, item.user);
        end
      end else if (frame_reserved_rows.exists(item.frame_id)) begin
        inflight_rows -= frame_reserved_rows[item.frame_id];
        inflight_packets--;
        frame_reserved_rows.delete(item.frame_id);
      end
    end

    // summaries
    sum_ready  <= 1'b0;
    dec_valid  <= 1'b0;
    dlv_ready  <= 1'b0;
    hold_ready <= 1'b0;
    if (reset_left > 0) begin
      sum_ready <= $urandom_range(0, 1);
      dec_valid <= $urandom_range(0, 1);
      dec <= port_decision_t'(16'($urandom));
      dlv_ready <= $urandom_range(0, 1);
      hold_ready <= $urandom_range(0, 1);
    end else begin
      bit take;
      if (sum_stall_left > 0) begin
        sum_stall_left--;
      end else if ($urandom_range(0, 999) < sum_stall_permille) begin
        sum_stall_left = $urandom_range(10, 300);
      end
      take = (sum_stall_left == 0) && ($urandom_range(0, 99) < sum_ready_pct);
      sum_ready <= take;
      if (sum_valid) begin
        packet_c pkt;
        if (expected_sums.size() == 0) $fatal(1, "summary tag %0d not expected", sum.tag);
        pkt = expected_sums[0];
        if (!pkt.seen) begin
          pkt.seen = 1'b1;
          if (pkt.check_latency) begin
            sum_latency_checks++;
            if (cycle - pkt.last_cycle > sum_latency_max) sum_latency_max = cycle - pkt.last_cycle;
            if (cycle - pkt.last_cycle > SUM_LATENCY + gate_delay) begin
              $fatal(1, "summary tag %0d after %0d cycles", pkt.tag, cycle - pkt.last_cycle);
            end
          end
        end
        if (take) begin
          pkt = expected_sums.pop_front();
          check_summary(pkt);
          decision_due.push_back(cycle + 1 + $urandom_range(0, decision_delay_max));
          if (decision_due[$] <= last_decision_due) decision_due[$] = last_decision_due + 1;
          last_decision_due = decision_due[$];
          pending_decisions.push_back(pkt);
          last_progress = cycle;
        end
      end

      // decisions, in the order of the summaries
      if (!hold_decisions && pending_decisions.size() > 0 && decision_due[0] <= cycle) begin
        packet_c pkt;
        port_decision_t decision;
        int pick;
        pkt  = pending_decisions.pop_front();
        pick = $urandom_range(0, 99);
        void'(decision_due.pop_front());
        decision.port = PORT_W'($urandom);
        decision.tag  = TAG_W'(pkt.tag);
        if (pick < deliver_pct) begin
          decision.action = ACTION_DELIVER;
          decision.reason = DROP_NONE;
          add_event(PORT_CNT_DELIVERED);
        end else if (pick < deliver_pct + hold_pct) begin
          decision.action = ACTION_HOLD;
          decision.reason = DROP_NONE;
          add_event(PORT_CNT_HELD);
        end else begin
          decision.action = ACTION_DROP;
          decision.reason = drop_reason_e'($urandom_range(0, 7));
          case (decision.reason)
            DROP_LOOKUP_MISS: add_event(PORT_CNT_LOOKUP_MISS);
            DROP_DISABLED: add_event(PORT_CNT_DISABLED);
            DROP_MALFORMED: add_event(PORT_CNT_MALFORMED);
            default: add_event(PORT_CNT_DROPPED);
          endcase
        end
        dec_valid <= 1'b1;
        dec <= decision;
        pkt.decided = 1'b1;
        pkt.action = decision.action;
        pkt.decision_cycle = cycle;
        if (decision.action != ACTION_DROP) begin
          pkt.check_latency = (live.size() > 0 && live[0] == pkt);
          pkt.seen = 1'b0;
          expected_out.push_back(pkt);
        end
        last_progress = cycle;
      end

      // payload rows
      begin
        bit dlv_take;
        bit hold_take;
        dlv_take  = ($urandom_range(0, 99) < dlv_ready_pct);
        hold_take = ($urandom_range(0, 99) < hold_ready_pct);
        dlv_ready  <= dlv_take;
        hold_ready <= hold_take;
        if (dlv_valid && hold_valid) $fatal(1, "delivered and held rows at once");
        if (dlv_valid || hold_valid) begin
          packet_c pkt;
          if (expected_out.size() == 0) $fatal(1, "row not expected");
          pkt = expected_out[0];
          if (!pkt.seen) begin
            pkt.seen = 1'b1;
            if (pkt.check_latency) begin
              dlv_latency_checks++;
              if (cycle - pkt.decision_cycle > dlv_latency_max) begin
                dlv_latency_max = cycle - pkt.decision_cycle;
              end
              if (cycle - pkt.decision_cycle > DLV_LATENCY) begin
                $fatal(1, "first row of tag %0d after %0d cycles", pkt.tag,
                       cycle - pkt.decision_cycle);
              end
            end
          end
          if ((dlv_valid && dlv_take) || (hold_valid && hold_take)) begin
            check_row(pkt, hold_valid, hold_valid ? hold_tag : dlv_tag,
                      hold_valid ? hold_data : dlv_data, hold_valid ? hold_last : dlv_last);
            last_progress = cycle;
          end
        end
      end

      // packets leave the fifo in order
      while (live.size() > 0 && live[0].decided && (live[0].action == ACTION_DROP ?
             cycle >= live[0].decision_cycle + 4 : live[0].output_done)) begin
        live_rows -= live[0].rows;
        void'(live.pop_front());
      end
    end

    if (quiet()) last_progress = cycle;
    if (cycle - last_progress > STALL_LIMIT) begin
      $display("overflows %0d, live rows %0d", overflow_expected, live_rows);
      $display("items %0d, summaries %0d, decisions %0d, rows %0d, live %0d, in frame %0b",
               items.size(), expected_sums.size(), pending_decisions.size(), expected_out.size(),
               live.size(), rx_in_frame);
      $fatal(1, "no progress for %0d cycles", STALL_LIMIT);
    end
    if (cycle > MAX_CYCLES) $fatal(1, "watchdog at cycle %0d", cycle);
    gate_step();
  end

  // the enable for the coming edge, after any reset decided above
  task automatic gate_step();
    bit requested;
    wake_history.push_back(wake);
    while (wake_history.size() > gate_delay + 1) void'(wake_history.pop_front());
    requested = wake_history[0] || busy;
    if (requested) quiet_cycles = 0;
    else if (quiet_cycles < 1_000_000) quiet_cycles++;
    if (!rst_n || reset_left > 0 || gate_idle < 0) begin
      clk_en = 1'b1;
    end else if (gate_forced_off) begin
      clk_en = 1'b0;
    end else begin
      clk_en = requested || (quiet_cycles <= gate_idle);
    end
    if (!clk_en) gated_cycles++;
    if (clk_en && !clk_en_seen) gate_wakes++;
    clk_en_seen = clk_en;
  endtask

  always @(negedge clk) begin
    if (rst_n && reset_left == 0 && u_dut.u_check.end_e_valid_r) begin
      int outcome;
      int dut_outcome;
      dut_outcome = -1;
      for (int index = 0; index < NUM_PORT_COUNTERS; index++) begin
        if (u_dut.u_check.cause[index]) dut_outcome = index;
      end
      if (frame_outcomes.size() == 0) $fatal(1, "verdict %0d without a frame", dut_outcome);
      outcome = frame_outcomes.pop_front();
      if ($test$plusargs("trace")) begin
        $display("%0d verdict %0d wrote %0b first %0d wr %0d free %0d rows %0d", cycle,
                 dut_outcome, u_dut.u_check.end_wrote_r, u_dut.u_check.end_first_row_r,
                 u_dut.wr_ptr, u_dut.free_ptr, u_dut.u_check.end_e_r.rows);
      end
      if (outcome != dut_outcome) begin
        $display("room fail %0b, desc room %0b, commit %0d, done %0d, wr %0d, free %0d",
                 u_dut.u_check.end_room_fail_r, u_dut.desc_room, u_dut.commit_ptr, u_dut.done_ptr,
                 u_dut.wr_ptr, u_dut.free_ptr);
        $fatal(1, "frame outcome %0d, expected %0d", dut_outcome, outcome);
      end
    end
  end

  task automatic check_summary(input packet_c pkt);
    logic [WINDOW_W-1:0] window;
    window = '0;
    for (int i = 0; i < WINDOW_BYTES && i < pkt.payload.size(); i++) begin
      window[8*i+:8] = pkt.payload[i];
    end
    if (sum.tag != TAG_W'(pkt.tag) || sum.src_ip != pkt.src_ip || sum.dst_ip != pkt.dst_ip
        || sum.dst_port != pkt.dst_port || sum.payload_len != LEN_W'(pkt.payload.size())
        || sum.timestamp != pkt.timestamp) begin
      $fatal(
          1, "summary tag %0d (expected %0d): fields %h %h %h %0d %0d, expected %h %h %h %0d %0d",
          sum.tag, pkt.tag, sum.src_ip, sum.dst_ip, sum.dst_port, sum.payload_len, sum.timestamp,
          pkt.src_ip, pkt.dst_ip, pkt.dst_port, pkt.payload.size(), pkt.timestamp);
    end
    if (sum.window != window) begin
      $fatal(1, "summary tag %0d window %h, expected %h", pkt.tag, sum.window, window);
    end
    summaries_checked++;
  endtask

  task automatic check_row(input packet_c pkt, input bit held, input logic [TAG_W-1:0] tag,
                           input logic [ROW_W-1:0] data, input bit last);
    int first = out_row_index * ROW_BYTES;
    if (held != (pkt.action == ACTION_HOLD)) $fatal(1, "tag %0d on the wrong stream", pkt.tag);
    if (tag != TAG_W'(pkt.tag)) $fatal(1, "row tag %0d, expected %0d", tag, pkt.tag);
    if (last != (out_row_index == pkt.rows - 1)) begin
      $fatal(1, "tag %0d row %0d last %0b of %0d rows", pkt.tag, out_row_index, last, pkt.rows);
    end
    for (int i = 0; i < ROW_BYTES && first + i < pkt.payload.size(); i++) begin
      if (data[8*i+:8] != pkt.payload[first+i]) begin
        $fatal(1, "tag %0d row %0d byte %0d: %h, expected %h", pkt.tag, out_row_index, i,
               data[8*i+:8], pkt.payload[first+i]);
      end
    end
    rows_checked++;
    out_row_index++;
    if (last) begin
      pkt.output_done = 1'b1;
      out_row_index   = 0;
      void'(expected_out.pop_front());
    end
  endtask

  // test sequence
  int seed;
  int boundary_lengths[] = '{
      1,
      2,
      15,
      16,
      17,
      18,
      31,
      32,
      33,
      47,
      48,
      49,
      63,
      64,
      65,
      79,
      80,
      81,
      127,
      128,
      129,
      191,
      192,
      193,
      1471,
      1472,
      8999,
      9000
  };
  int phase_stalls;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    ptp_base = {$urandom, $urandom};
    rst_n = 1'b0;
    init_done = 1'b0;
    test_mode = 1'b0;
    clk_en = 1'b1;
    rx_tvalid = 1'b0;
    sum_ready = 1'b0;
    dec_valid = 1'b0;
    dlv_ready = 1'b0;
    hold_ready = 1'b0;
    for (int index = 0; index < NUM_PORT_COUNTERS; index++) begin
      dut_counts[index] = 0;
      run_counts[index] = 0;
    end
    reset_left = 4;
    init_left  = 40;

    // frames during initialization are discarded
    wait_cycles(5);
    for (int i = 0; i < 3; i++) send(KIND_GOOD, 0, 5, 30, 0, 0, 2, 1'b0);
    send(KIND_GOOD, 1, 5, 1000, 0, 0, 0, 1'b0);
    while (!init_done) @(negedge clk);
    wait_quiet();

    // one frame of every kind, alone, so that every latency is measured
    for (int kind = 0; kind < KIND_COUNT; kind++) begin
      for (int vlans = 0; vlans < 3; vlans++) begin
        int payload_len = (kind == KIND_OVERSIZE) ? MAX_PAYLOAD_BYTES + 1 : rand_range(1, 200);
        send(kind_e'(kind), vlans, rand_range(5, 15), payload_len, rand_range(0, 20), 0, 0);
        wait_quiet();
      end
    end

    // payload lengths around beat and row boundaries, at every alignment
    foreach (boundary_lengths[i]) begin
      for (int vlans = 0; vlans < 3; vlans++) begin
        for (int ihl = 5; ihl <= 8; ihl++) begin
          send(KIND_GOOD, vlans, ihl, boundary_lengths[i], 0, 0, 0);
        end
      end
    end
    wait_quiet();
    foreach (boundary_lengths[i]) begin
      send(KIND_GOOD, rand_range(0, 2), rand_range(5, 15), boundary_lengths[i], 0, 0, 0);
      wait_quiet();
    end

    // mixed traffic with gaps and backpressure
    sum_ready_pct = 60;
    dlv_ready_pct = 70;
    hold_ready_pct = 50;
    decision_delay_max = 40;
    for (int i = 0; i < 1500; i++) send_random(10, 4);
    sum_ready_pct = 30;
    sum_stall_permille = 5;
    for (int i = 0; i < 1500; i++) send_random(10, 4);
    sum_stall_permille = 0;
    wait_quiet();

    // back-to-back frames, some long
    sum_ready_pct = 90;
    dlv_ready_pct = 90;
    hold_ready_pct = 90;
    decision_delay_max = 10;
    for (int i = 0; i < 1500; i++) send_random(0, 0);
    wait_quiet();

    // minimum frames every 4 cycles
    sum_ready_pct = 100;
    dlv_ready_pct = 100;
    hold_ready_pct = 100;
    decision_delay_max = 20;
    check_no_stall(1'b1);
    for (int i = 0; i < 3000; i++) send_min(0);
    check_no_stall(1'b0);
    wait_quiet();

    // minimum frames at line rate with a slow arbiter
    sum_ready_pct  = 50;
    dlv_ready_pct  = 80;
    hold_ready_pct = 80;
    check_no_stall(1'b1);
    for (int i = 0; i < 2000; i++) send_min(($urandom_range(0, 99) < 32) ? 7 : 6);
    check_no_stall(1'b0);
    wait_quiet();

    // overflow: no decisions until the fifo is full
    hold_decisions = 1'b1;
    sum_ready_pct = 20;
    overflow_expected = 0;
    while (overflow_expected < 8) begin
      send(($urandom_range(0, 9) == 0) ? random_kind() : KIND_GOOD, rand_range(0, 2), 5,
           ($urandom_range(0, 3) == 0) ? rand_range(200, 3000) : rand_range(1, 100), 0, 0,
           rand_range(0, 2), 1'b0);
      while (items.size() > 0) @(negedge clk);
    end
    wait_cycles(40);
    hold_decisions = 1'b0;
    sum_ready_pct = 80;
    dlv_ready_pct = 80;
    hold_ready_pct = 80;
    sum_stall_permille = 3;
    for (int i = 0; i < 200; i++) send_random(5, 3);
    sum_stall_permille = 0;
    wait_quiet();

    // clock gating: idle until the gated stages stop, then a burst at line rate
    sum_ready_pct = 100;
    dlv_ready_pct = 100;
    hold_ready_pct = 100;
    decision_delay_max = 20;
    gate_idle = 20;
    for (int round = 0; round < 10; round++) begin
      int stopped;
      gate_delay = round % 5;
      stopped = gated_cycles;
      wait_cycles(80);
      if (gated_cycles - stopped < 40) $fatal(1, "idle port not gated in round %0d", round);
      check_no_stall(1'b1);
      if (round % 2 == 0) begin
        for (int i = 0; i < 300; i++) send_min(($urandom_range(0, 99) < 32) ? 7 : 6);
      end else begin
        for (int i = 0; i < 100; i++) send_min(0);
      end
      check_no_stall(1'b0);
      wait_quiet();
    end

    // gating under mixed traffic with pauses long enough to stop the clock
    sum_ready_pct  = 70;
    dlv_ready_pct  = 70;
    hold_ready_pct = 70;
    for (int round = 0; round < 30; round++) begin
      gate_delay = $urandom_range(0, 4);
      for (int i = 0; i < 20; i++) send_random(10, ($urandom_range(0, 9) == 0) ? 120 : 4);
      wait_quiet();
    end

    // test mode clocks the port whatever the enable says
    test_mode = 1'b1;
    gate_forced_off = 1'b1;
    gate_delay = 0;
    for (int i = 0; i < 200; i++) send_random(5, 3);
    wait_quiet();
    test_mode = 1'b0;
    gate_forced_off = 1'b0;
    $display("gating: %0d cycles stopped, %0d wakes", gated_cycles, gate_wakes);
    if (gate_wakes < 20) $fatal(1, "too few wakes from a stopped clock");

    // reset in the middle of traffic, and a beat in the first cycle after it
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 40; i++) send_random(5, 2);
      send(KIND_GOOD, rand_range(0, 2), 5, rand_range(40, 400), 0, 0, 0, 1'b0, 2);
      send(KIND_GOOD, 0, 5, 30, 0, 0, 0, 1'b0);
      while (items.size() > 0 || !init_done) @(negedge clk);
      for (int i = 0; i < 100; i++) send_random(10, 3);
      wait_quiet();
    end

    // final counts
    wait_cycles(20);
    check_counters(1'b1, cycle);
    if (u_dut.u_store.wr_ptr_r != u_dut.u_drain.free_ptr_r) $fatal(1, "fifo rows left over");
    for (int index = 0; index < NUM_PORT_COUNTERS - 1; index++) begin
      if (run_counts[index] == 0) $fatal(1, "counter %0d never counted", index);
    end
    $display("summaries %0d, rows %0d, counts %p", summaries_checked, rows_checked, run_counts);
    $display("summary latency at most %0d cycles in %0d checks", sum_latency_max,
             sum_latency_checks);
    $display("first row latency at most %0d cycles in %0d checks", dlv_latency_max,
             dlv_latency_checks);
    $display("PASS tb_dfh_rx");
    $finish;
  end

  // a throughput phase must never wait for fifo room
  task automatic check_no_stall(input bit enable);
    stall_watch = enable;
  endtask

  always @(negedge clk) begin
    if (stall_watch && rst_n && cnt_inc[PORT_CNT_OVERFLOW]) begin
      $fatal(1, "overflow during a throughput phase");
    end
  end

endmodule
