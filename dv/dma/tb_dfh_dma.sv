module tb_dfh_dma;

  import dfh_pkg::*;

  localparam int CYCLES_PER_US = 384;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam longint FLUSH_BOUND_CYCLES = 64;
  // a write-back yields to data bursts for 255 cycles, then waits for its turn and its response
  localparam int WRITEBACK_LAG_MAX = 384;
  localparam int RANDOM_CHANNELS = 12;
  localparam int RANDOM_RINGS = 6;
  localparam int DISABLED_RING = 6;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [7:0] OVERFLOW_FLAGS = 8'(1 << FLAG_RING_OVERFLOW);
  localparam logic [7:0] GAP_FLAGS = 8'(1 << FLAG_GAP_BOUND);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  bit verbose;

  logic beat_valid;
  logic beat_ready;
  dma_beat_t beat;
  ring_cfg_t [NUM_RINGS-1:0] ring_cfg;
  logic [NUM_RINGS-1:0] irq_ack;
  ring_status_t [NUM_RINGS-1:0] ring_status;
  logic write_error;
  logic busy;

  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;

  logic dut_beat_ready;
  ring_status_t [NUM_RINGS-1:0] dut_ring_status;
  logic dut_write_error;
  logic dut_busy;
  logic dut_axi_awvalid;
  logic [AXI_ID_W-1:0] dut_axi_awid;
  logic [AXI_ADDR_W-1:0] dut_axi_awaddr;
  logic [7:0] dut_axi_awlen;
  logic [2:0] dut_axi_awsize;
  logic [1:0] dut_axi_awburst;
  logic [3:0] dut_axi_awcache;
  logic [2:0] dut_axi_awprot;
  logic dut_axi_wvalid;
  logic [AXI_DATA_W-1:0] dut_axi_wdata;
  logic [AXI_STRB_W-1:0] dut_axi_wstrb;
  logic dut_axi_wlast;
  logic dut_axi_bready;
  logic quiesce_valid;
  logic [CHANNEL_W-1:0] quiesce_channel;
  logic dut_quiesced_valid;
  logic [CHANNEL_W-1:0] dut_quiesced_channel;
  logic quiesced_valid;
  logic [CHANNEL_W-1:0] quiesced_channel;

  dfh_dma #(
      .CYCLES_PER_US(CYCLES_PER_US)
  ) dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_beat_valid (beat_valid),
      .o_beat_ready (dut_beat_ready),
      .i_beat       (beat),
      .i_ring_cfg   (ring_cfg),
      .i_irq_ack    (irq_ack),
      .o_ring_status(dut_ring_status),
      .o_write_error(dut_write_error),
      .i_quiesce_valid(quiesce_valid),
      .i_quiesce_channel(quiesce_channel),
      .o_quiesced_valid(dut_quiesced_valid),
      .o_quiesced_channel(dut_quiesced_channel),
      .o_axi_awvalid(dut_axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_awid   (dut_axi_awid),
      .o_axi_awaddr (dut_axi_awaddr),
      .o_axi_awlen  (dut_axi_awlen),
      .o_axi_awsize (dut_axi_awsize),
      .o_axi_awburst(dut_axi_awburst),
      .o_axi_awcache(dut_axi_awcache),
      .o_axi_awprot (dut_axi_awprot),
      .o_axi_wvalid (dut_axi_wvalid),
      .i_axi_wready (axi_wready),
      .o_axi_wdata  (dut_axi_wdata),
      .o_axi_wstrb  (dut_axi_wstrb),
      .o_axi_wlast  (dut_axi_wlast),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (dut_axi_bready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .o_busy       (dut_busy)
  );

  always #1 clk = !clk;

  // cases the stimulus must reach, read from inside the block
  typedef enum int {
    CASE_MARKER_WITH_MESSAGE,
    CASE_MARKER_OTHER_RING,
    CASE_MARKER_FLUSHED,
    CASE_RANGE_GROWS,
    CASE_FLUSH_RETRY,
    CASE_TWO_ROWS,
    CASE_LONG_BURST,
    CASE_DISCARD_BURST,
    CASE_INPUT_STALL,
    CASE_OUTSTANDING_FULL,
    CASE_MARKER_CARRY,
    CASE_OWED_START,
    CASE_START_REPLACED,
    CASE_REPEAT,
    CASE_SKID,
    CASE_QUIESCE_WAIT,
    CASES
  } case_e;

  int case_count[CASES];
  bit measure_stall;
  int stall_cycles;

  always @(negedge clk) begin
    if (measure_stall && beat_valid && !dut_beat_ready) stall_cycles++;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (dut.u_admit.marker_take && dut.u_admit.marker_same)
        case_count[CASE_MARKER_WITH_MESSAGE]++;
      if (dut.u_admit.marker_take && dut.u_admit.d_valid_r && dut.u_admit.d_first_r
          && !dut.u_admit.marker_same) begin
        case_count[CASE_MARKER_OTHER_RING]++;
      end
      if (dut.u_admit.marker_take && dut.u_admit.d_flush_r) case_count[CASE_MARKER_FLUSHED]++;
      if (dut.u_admit.drop && dut.u_admit.entry.valid && !dut.u_admit.is_start) begin
        case_count[CASE_RANGE_GROWS]++;
      end
      if (dut.u_admit.d_flush_r && dut.u_admit.queue_push) case_count[CASE_FLUSH_RETRY]++;
      if (&dut.u_admit.o_row_valid) case_count[CASE_TWO_ROWS]++;
      if (dut.u_stage.burst_push && dut.u_stage.open_burst_r.last_beat > 8) begin
        case_count[CASE_LONG_BURST]++;
      end
      if (dut.u_axi.discard_burst) case_count[CASE_DISCARD_BURST]++;
      if (beat_valid && !dut_beat_ready) case_count[CASE_INPUT_STALL]++;
      if (32'(dut.u_axi.pending_count) == AXI_MAX_OUTSTANDING) begin
        case_count[CASE_OUTSTANDING_FULL]++;
      end
      if (dut.u_admit.marker_take && dut.u_admit.part_start) case_count[CASE_OWED_START]++;
      if (dut.u_admit.drop && dut.u_admit.is_start && dut.u_admit.entry.valid
          && dut.u_admit.entry.range.has_start) begin
        case_count[CASE_START_REPLACED]++;
      end
      if (dut.u_admit.again) case_count[CASE_REPEAT]++;
      if (dut.u_quiesce.state_r != 2'd0 && beat_valid && dut_beat_ready) begin
        case_count[CASE_QUIESCE_WAIT]++;
      end
      if (dut.u_admit.again && (dut.u_admit.accept || dut.u_admit.flush_go)) begin
        case_count[CASE_SKID]++;
      end
    end
  end

  // software writes reach the block at the next edge
  ring_cfg_t [NUM_RINGS-1:0] cfg_request;
  logic [NUM_RINGS-1:0] ack_request;

  always @(posedge clk) begin
    ring_cfg <= cfg_request;
    irq_ack  <= ack_request;
    ack_request = '0;
  end

  // outputs are sampled mid-cycle, so no check races the clock edge
  always @(negedge clk) begin
    beat_ready = dut_beat_ready;
    ring_status = dut_ring_status;
    write_error = dut_write_error;
    busy = dut_busy;
    axi_awvalid = dut_axi_awvalid;
    axi_awid = dut_axi_awid;
    axi_awaddr = dut_axi_awaddr;
    axi_awlen = dut_axi_awlen;
    axi_awsize = dut_axi_awsize;
    axi_awburst = dut_axi_awburst;
    axi_awcache = dut_axi_awcache;
    axi_awprot = dut_axi_awprot;
    axi_wvalid = dut_axi_wvalid;
    axi_wdata = dut_axi_wdata;
    axi_wstrb = dut_axi_wstrb;
    axi_wlast = dut_axi_wlast;
    axi_bready = dut_axi_bready;
    quiesced_valid = dut_quiesced_valid;
    quiesced_channel = dut_quiesced_channel;
  end

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no finish after %0d cycles", cycle);
    end
  end

  // messages

  class Message;
    int ring;
    int channel;
    logic [7:0] kind;
    logic [7:0] flags;
    longint unsigned seq;
    longint unsigned count;
    int msg_len;
    int slots;
    byte unsigned bytes[];
    bit accepted;
    bit delivered;
    bit restated;
    bit forgotten;
    longint quiesce_deadline;
    longint accept_cycle;
    int unsigned accept_consumer[NUM_RINGS];
  endclass

  class Marker;
    int ring;
    int channel;
    longint unsigned first;
    longint unsigned count;
  endclass

  // one record as read back from a ring, a restated session start counts as a marker
  class Record;
    bit marker;
    bit start;
    int channel;
    longint unsigned seq;
    longint unsigned count;
    Message message;
  endclass

  Message sent[$];
  Message channel_sent[NUM_CHANNELS][$];
  Message by_key[longint unsigned];
  Marker channel_markers[NUM_CHANNELS][$];
  Record got[NUM_RINGS][$];
  longint unsigned next_seq[NUM_CHANNELS];
  int wraps;
  int markers_seen;
  int messages_seen;

  // ring layout as software sets it

  longint unsigned ring_base[NUM_RINGS];
  int ring_log2[NUM_RINGS];
  longint unsigned ring_writeback[NUM_RINGS];
  bit ring_on[NUM_RINGS];
  bit ring_stopped_seen[NUM_RINGS];
  bit ring_closing[NUM_RINGS];
  int unsigned consumer[NUM_RINGS];
  int unsigned read_ptr[NUM_RINGS];
  int unsigned acked_upto[NUM_RINGS];
  int unsigned last_writeback[NUM_RINGS];
  int unsigned last_producer[NUM_RINGS];
  int unsigned dropped_base[NUM_RINGS];
  bit acked[longint unsigned];

  // host memory

  logic [511:0] memory[longint unsigned];

  // reference model of ring contents

  bit model_on;
  int unsigned model_reserved[NUM_RINGS];
  int model_dropped[NUM_RINGS];
  bit model_valid[NUM_CHANNELS];
  bit model_queued[NUM_CHANNELS];
  int model_ring[NUM_CHANNELS];
  // owed records of a channel in the order the ring gets them: the range dropped, a dropped
  // session start, the range dropped after that start
  bit model_has_range[NUM_CHANNELS];
  longint unsigned model_first[NUM_CHANNELS];
  longint unsigned model_end[NUM_CHANNELS];
  bit model_has_start[NUM_CHANNELS];
  longint unsigned model_start[NUM_CHANNELS];
  bit model_has_next[NUM_CHANNELS];
  longint unsigned model_next_first[NUM_CHANNELS];
  longint unsigned model_next_end[NUM_CHANNELS];
  int model_queue[$];
  Record expected[NUM_RINGS][$];

  // message driver

  Message send_queue[$];
  Message current;
  int beat_index;
  int valid_percent;
  bit releasing;
  bit hold_responses = 0;
  int watch_ring = -1;
  longint watch_cycle = -1;
  longint first_accept_cycle;
  longint release_cycle;

  // A quiesce report of dfh_out comes between records and after two cycles without a beat. The
  // records taken before it must be written, with their responses, before the block reports it.
  int quiesce_request = -1;
  int quiesce_idle = 0;
  int quiesce_pending = -1;
  int quiesce_reports = 0;
  Message quiesce_waiting[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      quiesce_pending = -1;
      quiesce_waiting.delete();
    end else if (quiesced_valid) begin
      if (quiesce_pending < 0) $fatal(1, "quiesce report without a quiesce");
      if (int'(quiesced_channel) != quiesce_pending) begin
        $fatal(1, "quiesce report for channel %0d, sent %0d", quiesced_channel, quiesce_pending);
      end
      foreach (quiesce_waiting[i]) begin
        if (quiesce_waiting[i].quiesce_deadline < 0) quiesce_waiting[i].quiesce_deadline = cycle;
      end
      quiesce_waiting.delete();
      quiesce_pending = -1;
      quiesce_reports++;
      if (verbose) $display("%0d quiesced channel %0d", cycle, quiesced_channel);
    end
  end

  always @(posedge clk) begin
    quiesce_valid <= 1'b0;
    if (!rst_n && !releasing) begin
      beat_valid <= 1'b0;
      current = null;
      beat_index = 0;
      quiesce_request = -1;
      quiesce_idle = 0;
    end else begin
      if (releasing) begin
        releasing = 0;
        current = null;
        beat_index = 0;
      end else if (beat_valid && beat_ready) begin
        if (beat_index == 0) begin
          current.accepted = 1;
          current.accept_cycle = cycle;
          if (first_accept_cycle < 0) first_accept_cycle = cycle;
          for (int r = 0; r < NUM_RINGS; r++) begin
            current.accept_consumer[r] = ring_cfg[r].consumer;
          end
          if (model_on) Bench::model_message(current);
          if (verbose) begin
            $display("%0d accept ring %0d channel %0d seq %0d slots %0d", cycle, current.ring,
                     current.channel, current.seq, current.slots);
          end
        end
        beat_index++;
        if (beat_index == current.slots) begin
          current = null;
          beat_index = 0;
        end
      end
      if ((!beat_valid || beat_ready) && current == null && quiesce_request >= 0) begin
        beat_valid <= 1'b0;
        beat <= '0;
        quiesce_idle++;
        if (quiesce_idle == 2) begin
          quiesce_valid <= 1'b1;
          quiesce_channel <= CHANNEL_W'(quiesce_request);
          quiesce_pending = quiesce_request;
          foreach (sent[i]) begin
            if (sent[i].accepted) quiesce_waiting.push_back(sent[i]);
          end
          quiesce_request = -1;
          quiesce_idle = 0;
          if (verbose) $display("%0d quiesce channel %0d", cycle, quiesce_pending);
        end
      end else if (!beat_valid || beat_ready) begin
        if (current == null && send_queue.size() != 0) begin
          current = send_queue.pop_front();
        end
        if (current != null && $urandom_range(99) < valid_percent) begin
          beat_valid <= 1'b1;
          beat <= Bench::make_beat(current, beat_index);
        end else begin
          beat_valid <= 1'b0;
          beat <= '0;
        end
      end
    end
  end

  // host memory slave

  class Burst;
    longint unsigned addr;
    int len;
    int beats;
    int ring;
    bit writeback;
    bit error;
    bit address_done;
    longint ready_cycle;
    int unsigned slots[$];
  endclass

  Burst address_queue[$];
  Burst response_queue[$];
  Burst ahead;
  int outstanding;
  int max_outstanding;
  int awready_percent;
  int wready_percent;
  int response_latency_max;
  bit inject_error[NUM_RINGS];
  int write_error_pulses;
  longint record_done_cycle[longint unsigned];

  always @(posedge clk) begin
    if (!rst_n) begin
      address_queue.delete();
      response_queue.delete();
      ahead = null;
      outstanding = 0;
      axi_awready <= 1'b0;
      axi_wready <= 1'b0;
      axi_bvalid <= 1'b0;
      axi_bresp <= RESP_OKAY;
      axi_bid <= '0;
    end else begin
      if (axi_bvalid && axi_bready) begin
        Bench::complete_burst(response_queue.pop_front());
        outstanding--;
      end

      if (axi_awvalid && axi_awready) begin
        if (verbose) $display("%0d aw %h len %0d", cycle, axi_awaddr, axi_awlen);
        if (watch_ring >= 0 && watch_cycle < 0 && axi_awaddr >= ring_base[watch_ring]
            && axi_awaddr < ring_base[watch_ring] + (64'd1 << ring_log2[watch_ring])) begin
          watch_cycle = cycle;
        end
        Bench::check_address_attributes();
        if (ahead != null) begin
          if (ahead.addr != axi_awaddr || ahead.len != int'(axi_awlen)) begin
            $fatal(1, "address %h differs from the one its data went to", axi_awaddr);
          end
          ahead.address_done = 1;
          ahead = null;
        end else begin
          address_queue.push_back(Bench::decode_address(axi_awaddr, int'(axi_awlen)));
          address_queue[$].address_done = 1;
        end
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > AXI_MAX_OUTSTANDING) begin
          $fatal(1, "%0d bursts outstanding", outstanding);
        end
      end

      if (axi_wvalid && axi_wready) begin
        Burst b;
        if (address_queue.size() == 0) begin
          if (!axi_awvalid || ahead != null) $fatal(1, "write data before its address");
          Bench::check_address_attributes();
          ahead = Bench::decode_address(axi_awaddr, int'(axi_awlen));
          address_queue.push_back(ahead);
        end
        b = address_queue[0];
        if (verbose) begin
          $display("%0d w %h beat %0d data %h strb %h", cycle, b.addr, b.beats, axi_wdata[127:0],
                   axi_wstrb);
        end
        Bench::write_beat(b);
        b.beats++;
        if (axi_wlast != (b.beats == b.len + 1)) begin
          $fatal(1, "wlast %0d on beat %0d of %0d", axi_wlast, b.beats, b.len + 1);
        end
        if (axi_wlast) begin
          void'(address_queue.pop_front());
          b.ready_cycle = cycle + $urandom_range(response_latency_max);
          if (!b.writeback && inject_error[b.ring]) begin
            b.error = 1;
            inject_error[b.ring] = 0;
          end
          response_queue.push_back(b);
        end
      end

      if (!axi_bvalid || axi_bready) begin
        if (response_queue.size() != 0 && response_queue[0].address_done
            && response_queue[0].ready_cycle <= cycle && !hold_responses) begin
          axi_bvalid <= 1'b1;
          axi_bresp  <= response_queue[0].error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          axi_bvalid <= 1'b0;
        end
      end

      axi_awready <= ($urandom_range(99) < awready_percent);
      axi_wready  <= ($urandom_range(99) < wready_percent);
    end
  end

  // status checks every cycle
  bit check_writeback_lag;
  int writeback_lag[NUM_RINGS];
  int unsigned lag_writeback[NUM_RINGS];
  int writeback_lag_peak;

  always @(posedge clk) begin
    if (rst_n) begin
      if (write_error) write_error_pulses++;
      for (int r = 0; r < NUM_RINGS; r++) begin
        // counted from the later of the last write-back and the last cycle with nothing to write back
        if (check_writeback_lag && ring_on[r] && ring_status[r].producer != last_writeback[r]
            && last_writeback[r] == lag_writeback[r]) begin
          writeback_lag[r]++;
          if (writeback_lag[r] > writeback_lag_peak) writeback_lag_peak = writeback_lag[r];
          if (writeback_lag[r] > WRITEBACK_LAG_MAX) begin
            $fatal(1, "ring %0d producer %0d not written back for %0d cycles", r,
                   ring_status[r].producer, writeback_lag[r]);
          end
        end else begin
          writeback_lag[r] = 0;
        end
        lag_writeback[r] = last_writeback[r];
        if (ring_log2[r] != 0 && ring_on[r]) begin
          if ((acked_upto[r] - ring_status[r].producer) >= 32'h8000_0000) begin
            $fatal(1, "ring %0d producer %0d passes acknowledged data %0d", r,
                   ring_status[r].producer, acked_upto[r]);
          end
          if ((ring_status[r].producer - last_producer[r]) >= 32'h8000_0000) begin
            $fatal(1, "ring %0d producer went back from %0d to %0d", r, last_producer[r],
                   ring_status[r].producer);
          end
          last_producer[r] = ring_status[r].producer;
        end
      end
    end
  end

  // software side
  longint unsigned ring_last_seq[longint unsigned];

  // random traffic
  int channel_ring[RANDOM_CHANNELS];
  bit stop_traffic;
  bit traffic_done;

  // test sequence
  int unsigned seed;

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles - 1) @(posedge clk);
    @(negedge clk);
    releasing = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    verbose = $test$plusargs("verbose");
    void'($urandom(seed));
    $display("tb_dfh_dma seed %0d", seed);

    rst_n = 1'b0;
    beat_valid = 1'b0;
    beat = '0;
    quiesce_valid = 1'b0;
    quiesce_channel = '0;
    cfg_request = '0;
    ack_request = '0;
    releasing = 0;
    model_on = 0;
    first_accept_cycle = -1;
    max_outstanding = 0;
    write_error_pulses = 0;
    wraps = 0;
    markers_seen = 0;
    foreach (case_count[k]) case_count[k] = 0;
    messages_seen = 0;
    // odd channels start a little below a 32-bit boundary, so that ranges cross it
    foreach (next_seq[c]) begin
      next_seq[c] = c[0] ? (64'(c) << 32) - 64'(40 * c) : 64'(c) << 20;
    end
    foreach (inject_error[r]) inject_error[r] = 0;
    foreach (ring_closing[r]) ring_closing[r] = 0;
    foreach (ring_log2[r]) ring_log2[r] = 0;
    awready_percent = 70;
    wready_percent = 70;
    response_latency_max = 400;
    valid_percent = 100;
    measure_stall = 0;
    check_writeback_lag = 0;
    writeback_lag_peak = 0;
    foreach (writeback_lag[r]) writeback_lag[r] = 0;
    foreach (lag_writeback[r]) lag_writeback[r] = 0;

    Bench::setup_random_rings();
    do_reset(8);
    for (int r = 0; r < NUM_RINGS; r++) Bench::forget_ring(r);
    Bench::clear_phase();

    // random traffic under backpressure and slow software
    Bench::random_phase("random", 15000, 400);
    awready_percent = 100;
    wready_percent = 100;
    response_latency_max = 30;
    Bench::clear_phase();
    Bench::random_phase("random fast", 8000, 60);
    Bench::clear_phase();
    Bench::throughput_phase(20000);

    // reset in mid-traffic, then a beat in the first cycle after reset
    awready_percent = 60;
    wready_percent = 60;
    response_latency_max = 100;
    Bench::clear_phase();
    stop_traffic = 0;
    traffic_done = 0;
    fork
      Bench::generate_traffic(100000);
      Bench::software(100);
      begin
        repeat ($urandom_range(300, 900)) @(posedge clk);
        stop_traffic = 1;
      end
    join
    if (Bench::bus_idle() && current == null) $fatal(1, "reset test: traffic was idle at reset");
    rst_n <= 1'b0;
    @(posedge clk);
    send_queue.delete();
    Bench::setup_random_rings();
    for (int r = 0; r < NUM_RINGS; r++) Bench::forget_ring(r);
    repeat (4) @(posedge clk);
    acked.delete();
    Bench::clear_phase();
    for (int r = 0; r < NUM_RINGS; r++) dropped_base[r] = 0;
    send_queue.push_back(Bench::make_message(0, 0, REC_MESSAGE, 100, 0));
    Bench::register_message(send_queue[0]);
    first_accept_cycle = -1;
    valid_percent = 100;
    @(negedge clk);
    releasing = 1;
    @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle + 1;
    @(posedge clk);
    @(posedge clk);
    if (first_accept_cycle != release_cycle) begin
      $fatal(1, "reset test: first beat taken at %0d, reset ended at %0d", first_accept_cycle,
             release_cycle);
    end
    Bench::random_phase("after reset", 6000, 200);

    Bench::test_full_ring();
    Bench::test_session_change();
    Bench::test_quiesce();
    Bench::test_quiesce_repeats();
    Bench::test_flush_bound();
    Bench::test_writeback_wait();
    Bench::test_disabled_ring();
    Bench::test_restart_outstanding();
    Bench::test_write_error();
    Bench::test_interrupts();

    if (wraps == 0) $fatal(1, "no record wrapped at a ring end");
    for (int k = 0; k < CASES; k++) begin
      case_e name;
      name = case_e'(k);
      $display("case %s: %0d", name.name(), case_count[k]);
      if (case_count[k] == 0) $fatal(1, "case %s never reached", name.name());
    end
    $display("PASS tb_dfh_dma");
    $finish;
  end

  // the routines sit in a class because Verilator inlines module tasks at every call
  // and the build then takes minutes. Class code must not read the block's outputs
  // directly (it would race the edge), only the sampled copies above.
  class Bench;

    static function automatic longint unsigned message_key(int channel, logic [7:0] kind,
                                                           longint unsigned seq);
      return (longint'(channel) << 40) | (longint'(kind) << 32) | (seq & 64'hFFFF_FFFF);
    endfunction

    static function automatic Message make_message(int ring, int channel, logic [7:0] kind,
                                                   int msg_len, longint unsigned lost_count);
      Message m = new();
      longint unsigned timestamp;
      m.ring = ring;
      m.channel = channel;
      m.kind = kind;
      m.quiesce_deadline = -1;
      m.seq = next_seq[channel];
      m.msg_len = msg_len;
      if (kind == REC_LOST) begin
        m.flags   = GAP_FLAGS;
        m.count   = lost_count;
        m.msg_len = 0;
      end else if (kind == REC_SESSION_START) begin
        m.flags   = 8'h00;
        m.count   = 0;
        m.msg_len = 0;
      end else begin
        // a snapshot message owes nothing when dropped, so the random messages of the channel's
        // own sequence space leave the snapshot flag clear
        m.flags = 8'($urandom_range(7) << 1);
        m.count = 1;
      end
      next_seq[channel] += m.count;
      m.slots = (32 + m.msg_len + 63) / 64;
      m.bytes = new[m.slots * 64];
      foreach (m.bytes[i]) m.bytes[i] = 8'h00;
      timestamp  = {$urandom(), $urandom()};
      m.bytes[0] = kind;
      m.bytes[1] = m.flags;
      m.bytes[2] = 8'(channel);
      m.bytes[3] = 8'(channel >> 8);
      m.bytes[4] = 8'($urandom_range(31));
      m.bytes[6] = 8'(m.msg_len);
      m.bytes[7] = 8'(m.msg_len >> 8);
      for (int i = 0; i < 8; i++) begin
        m.bytes[8+i]  = 8'(m.seq >> (8 * i));
        m.bytes[16+i] = 8'(timestamp >> (8 * i));
        m.bytes[24+i] = 8'(m.count >> (8 * i));
      end
      for (int i = 0; i < m.msg_len; i++) begin
        m.bytes[32+i] = 8'($urandom());
      end
      return m;
    endfunction

    static function automatic void register_message(Message m);
      sent.push_back(m);
      channel_sent[m.channel].push_back(m);
      by_key[message_key(m.channel, m.kind, m.seq)] = m;
    endfunction

    static function automatic int unsigned ring_slots(int r);
      return 32'd1 << (ring_log2[r] - 6);
    endfunction

    static task automatic configure_ring(int r, int log2_size, bit enable);
      ring_base[r] = 64'h0000_0040_0000_0000 + (64'(r) << 24);
      ring_log2[r] = log2_size;
      ring_writeback[r] = 64'h0000_0080_0000_0000 + 64'(r) * 64 + 64'(4 * $urandom_range(15));
      ring_on[r] = enable;
      cfg_request[r].base = ring_base[r];
      cfg_request[r].size_log2 = 5'(log2_size);
      cfg_request[r].writeback = ring_writeback[r];
      cfg_request[r].enable = enable;
      cfg_request[r].consumer = 32'd0;
      cfg_request[r].irq_count = 16'd0;
      cfg_request[r].irq_time_us = 24'd0;

      // the checks follow the ring once the block has seen it enabled
      if (enable) begin
        ring_on[r] = 0;
        repeat (3) @(posedge clk);
        ring_on[r] = 1;
      end
    endtask

    static function automatic void forget_ring(int r);
      longint unsigned key;
      longint unsigned stale[$];
      if (acked.first(key)) begin
        do begin if ((key >> 32) == longint'(r)) stale.push_back(key);
            end while (acked.next(key));
      end
      foreach (stale[i]) acked.delete(stale[i]);
      consumer[r] = 0;
      read_ptr[r] = 0;
      acked_upto[r] = 0;
      last_writeback[r] = 0;
      last_producer[r] = 0;
      ring_stopped_seen[r] = 0;
      got[r].delete();
    endfunction

    static task automatic set_consumer(int r, int unsigned value);
      consumer[r] = value;
      cfg_request[r].consumer = value;
    endtask

    static function automatic byte unsigned memory_byte(longint unsigned addr);
      if (!memory.exists(addr >> 6)) begin
        $fatal(1, "read of unwritten host memory at %h", addr);
      end
      return memory[addr>>6][8*(addr&63)+:8];
    endfunction

    static function automatic bit model_active(int r);
      return ring_on[r] && !ring_stopped_seen[r];
    endfunction

    static function automatic int unsigned model_space(int r, int unsigned ring_consumer);
      return ring_slots(r) - (model_reserved[r] - ring_consumer);
    endfunction

    static function automatic bit model_multi(int c);
      return model_valid[c] && (model_has_next[c] || (model_has_range[c] && model_has_start[c]));
    endfunction

    // the oldest owed record of a channel goes to its ring
    static function automatic void model_marker(int channel);
      Record e = new();
      int r = model_ring[channel];
      e.marker = 1;
      e.channel = channel;
      if (model_has_range[channel]) begin
        e.start = 0;
        e.seq = model_first[channel];
        e.count = model_end[channel] - model_first[channel];
        model_has_range[channel] = 0;
      end else begin
        e.start = 1;
        e.seq = model_start[channel];
        e.count = 0;
        model_has_start[channel] = 0;
        model_has_range[channel] = model_has_next[channel];
        model_first[channel] = model_next_first[channel];
        model_end[channel] = model_next_end[channel];
        model_has_next[channel] = 0;
      end
      model_valid[channel] = model_has_range[channel] || model_has_start[channel];
      expected[r].push_back(e);
      model_reserved[r] += 1;
    endfunction

    static function automatic void model_write(Message m);
      Record e = new();
      e.marker = 0;
      e.channel = m.channel;
      e.seq = m.seq;
      e.count = m.count;
      e.message = m;
      expected[m.ring].push_back(e);
      model_reserved[m.ring] += m.slots;
    endfunction

    static function automatic void model_drop(Message m, bit open);
      int c = m.channel;
      model_dropped[m.ring]++;
      if (open) begin
        model_ring[c] = m.ring;
        model_has_range[c] = 0;
        model_has_start[c] = 0;
        model_has_next[c] = 0;
      end
      model_valid[c] = 1;
      if (m.kind == REC_SESSION_START) begin
        model_has_start[c] = 1;
        model_start[c] = m.seq;
        model_has_next[c] = 0;
      end else if (model_has_start[c]) begin
        if (!model_has_next[c]) model_next_first[c] = m.seq;
        model_has_next[c] = 1;
        model_next_end[c] = m.seq + m.count;
      end else begin
        if (!model_has_range[c]) model_first[c] = m.seq;
        model_has_range[c] = 1;
        model_end[c] = m.seq + m.count;
      end
    endfunction

    static function automatic void model_message(Message m);
      int r = m.ring;
      int c = m.channel;
      int old = model_ring[c];
      bit pending;
      // all but the last owed record go out ahead of the record while the old ring has room
      while (model_multi(c) && model_active(old) && model_space(old, m.accept_consumer[old]) >= 1) begin
        model_marker(c);
      end
      pending = model_valid[c];
      if (!model_active(r)) begin
        model_dropped[r]++;
      end else if (pending && old == r) begin
        if (model_space(r, m.accept_consumer[r]) >= 32'(m.slots + 1)) begin
          model_marker(c);
          model_write(m);
        end else begin
          model_drop(m, 0);
        end
      end else if (pending && model_active(
              old
          ) && model_space(
              old, m.accept_consumer[old]
          ) < 1) begin
        model_drop(m, 0);
      end else begin
        if (pending && model_active(old)) begin
          model_marker(c);
        end
        model_valid[c] = 0;
        if (model_space(r, m.accept_consumer[r]) >= 32'(m.slots)) begin
          model_write(m);
        end else begin
          model_drop(m, 1);
        end
      end
      if (model_valid[c] && !model_queued[c]) begin
        model_queue.push_back(c);
        model_queued[c] = 1;
      end
    endfunction

    // pending ranges go out in queue order while their rings have room
    static function automatic void model_flush();
      bit progress = 1;
      while (progress) begin
        int n = model_queue.size();
        progress = 0;
        for (int i = 0; i < n; i++) begin
          int c = model_queue.pop_front();
          int r = model_ring[c];
          if (!model_valid[c] || !model_active(r)) begin
            model_valid[c]  = 0;
            model_queued[c] = 0;
          end else if (model_space(r, consumer[r]) >= 1) begin
            model_marker(c);
            model_queued[c] = model_valid[c];
            if (model_valid[c]) model_queue.push_back(c);
            progress = 1;
          end else begin
            model_queue.push_back(c);
          end
        end
      end
    endfunction

    static function automatic void model_clear();
      foreach (model_reserved[r]) model_reserved[r] = 0;
      foreach (model_dropped[r]) model_dropped[r] = 0;
      foreach (model_valid[c]) begin
        model_valid[c]  = 0;
        model_queued[c] = 0;
      end
      model_queue.delete();
      foreach (expected[r]) expected[r].delete();
    endfunction

    static function automatic dma_beat_t make_beat(Message m, int index);
      dma_beat_t b;
      int remaining = 32 + m.msg_len - 64 * index;
      b.ring = RING_W'(m.ring);
      b.last = (index == m.slots - 1);
      b.data = '0;
      b.keep = '0;
      for (int i = 0; i < 64; i++) begin
        if (i < remaining) begin
          b.keep[i] = 1'b1;
          b.data[8*i+:8] = m.bytes[64*index+i];
        end else begin
          b.data[8*i+:8] = 8'($urandom());
        end
      end
      return b;
    endfunction

    static function automatic Burst decode_address(longint unsigned addr, int len);
      Burst b = new();
      b.addr = addr;
      b.len = len;
      b.beats = 0;
      b.ring = -1;
      b.writeback = 0;
      b.error = 0;
      b.address_done = 0;
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_log2[r] != 0 && addr >= ring_base[r]
            && addr < ring_base[r] + (64'd1 << ring_log2[r])) begin
          b.ring = r;
          if (addr + 64 * (len + 1) > ring_base[r] + (64'd1 << ring_log2[r])) begin
            $fatal(1, "burst at %h len %0d crosses the end of ring %0d", addr, len, r);
          end
        end
        if (ring_log2[r] != 0 && (addr >> 6) == (ring_writeback[r] >> 6)) begin
          b.ring = r;
          b.writeback = 1;
        end
      end
      if (b.ring < 0) $fatal(1, "write to %h outside every ring at cycle %0d", addr, cycle);
      if (!b.writeback && !ring_on[b.ring] && !ring_closing[b.ring]) begin
        $fatal(1, "write to disabled ring %0d", b.ring);
      end
      if (b.writeback && len != 0) $fatal(1, "write-back burst of %0d beats", len + 1);
      if (len > 63) $fatal(1, "burst of %0d beats", len + 1);
      if ((addr & 63) != 0) $fatal(1, "unaligned burst address %h", addr);
      if ((addr & 4095) + 64 * (len + 1) > 4096) begin
        $fatal(1, "burst at %h len %0d crosses 4 KiB", addr, len);
      end
      return b;
    endfunction

    static function automatic void check_address_attributes();
      if (axi_awsize != 3'd6 || axi_awburst != 2'b01 || axi_awcache != 4'b0011
          || axi_awprot != 3'b000 || axi_awid != '0) begin
        $fatal(1, "write address attributes size %0d burst %0d cache %0d prot %0d id %0d",
               axi_awsize, axi_awburst, axi_awcache, axi_awprot, axi_awid);
      end
    endfunction

    static function automatic void write_beat(Burst b);
      longint unsigned addr = b.addr + 64 * b.beats;
      logic [511:0] line;
      int r = b.ring;
      line = memory.exists(addr >> 6) ? memory[addr>>6] : '0;
      for (int i = 0; i < 64; i++) begin
        if (axi_wstrb[i]) line[8*i+:8] = axi_wdata[8*i+:8];
      end
      memory[addr>>6] = line;
      if (b.writeback) begin
        int lane = int'((ring_writeback[r] >> 2) & 15);
        int unsigned value = axi_wdata[32*lane+:32];
        if (axi_wstrb != (64'hF << (4 * lane))) begin
          $fatal(1, "ring %0d write-back strobe %h", r, axi_wstrb);
        end
        if ((value - last_writeback[r]) >= 32'h8000_0000) begin
          $fatal(1, "ring %0d write-back went back from %0d to %0d", r, last_writeback[r], value);
        end
        if ((acked_upto[r] - value) >= 32'h8000_0000) begin
          $fatal(1, "ring %0d write-back %0d passes acknowledged data %0d", r, value,
                 acked_upto[r]);
        end
        last_writeback[r] = value;
      end else begin
        int unsigned n = ring_slots(r);
        int unsigned index = int'((addr - ring_base[r]) >> 6);
        int unsigned slot = consumer[r] + ((index - consumer[r]) & (n - 1));
        if (axi_wstrb != '1) $fatal(1, "ring %0d data strobe %h", r, axi_wstrb);
        if ((slot - consumer[r]) < (ring_status[r].producer - consumer[r])) begin
          $fatal(1, "ring %0d slot %0d written while published and not consumed", r, slot);
        end
        b.slots.push_back(slot);
      end
    endfunction

    static function automatic void complete_burst(Burst b);
      int r = b.ring;
      if (b.error) begin
        return;
      end
      if (b.writeback) return;
      foreach (b.slots[i]) acked[(longint'(r)<<32)|b.slots[i]] = 1;
      while (acked.exists(
          (longint'(r) << 32) | acked_upto[r]
      )) begin
        acked.delete((longint'(r) << 32) | acked_upto[r]);
        record_done_cycle[(longint'(r)<<32)|acked_upto[r]] = cycle;
        acked_upto[r]++;
      end
    endfunction

    // parse records up to the producer, optionally handing the slots back
    static task automatic read_ring(int r, bit consume, int max_records);
      int unsigned n = ring_slots(r);
      int unsigned producer = ring_status[r].producer;
      int records = 0;
      while (read_ptr[r] != producer && records < max_records) begin
        int unsigned slot = read_ptr[r];
        longint unsigned addr = ring_base[r] + 64 * (slot & (n - 1));
        byte unsigned head[32];
        int msg_len;
        int slots;
        logic [7:0] kind;
        logic [7:0] flags;
        int channel;
        longint unsigned seq;
        longint unsigned count;
        Record rec = new();
        longint unsigned order_key;
        for (int i = 0; i < 32; i++) head[i] = memory_byte(addr + i);
        kind = head[0];
        flags = head[1];
        channel = int'({head[3], head[2]});
        msg_len = int'({head[7], head[6]});
        seq = 0;
        count = 0;
        for (int i = 7; i >= 0; i--) begin
          seq   = (seq << 8) | head[8+i];
          count = (count << 8) | head[24+i];
        end
        slots = (32 + msg_len + 63) / 64;
        if ((producer - slot) < slots) begin
          $fatal(1, "ring %0d record at slot %0d runs past producer %0d", r, slot, producer);
        end
        if ((slot & (n - 1)) + slots > n) wraps++;
        rec.channel = channel;
        rec.seq = seq;
        rec.count = count;
        rec.start = 0;
        if (kind == REC_SESSION_START && flags == OVERFLOW_FLAGS) begin
          // a session start that was dropped, restated with the new session's first sequence
          longint unsigned key = message_key(channel, kind, seq);
          Message m;
          if (msg_len != 0 || head[4] != 0 || head[5] != 0 || count != 0) begin
            $fatal(1, "ring %0d restated start at slot %0d has a length, line or count", r, slot);
          end
          for (int i = 16; i < 24; i++) begin
            if (head[i] != 0) $fatal(1, "ring %0d restated start at slot %0d has a timestamp", r, slot);
          end
          for (int i = 32; i < 64; i++) begin
            if (memory_byte(addr + i) != 0) begin
              $fatal(1, "ring %0d restated start slot %0d is not zero past the record", r, slot);
            end
          end
          if (!by_key.exists(key)) begin
            $fatal(1, "ring %0d restated start channel %0d seq %0d was never sent", r, channel, seq);
          end
          m = by_key[key];
          if (m.delivered || m.restated) begin
            $fatal(1, "ring %0d restated start channel %0d seq %0d written twice", r, channel, seq);
          end
          if (!m.accepted) $fatal(1, "ring %0d start channel %0d seq %0d restated early", r, channel, seq);
          m.restated = 1;
          rec.marker = 1;
          rec.start = 1;
          markers_seen++;
        end else if (kind == REC_LOST && flags == OVERFLOW_FLAGS) begin
          Marker mk = new();
          if (msg_len != 0 || head[4] != 0 || head[5] != 0) begin
            $fatal(1, "ring %0d marker at slot %0d has a length or line", r, slot);
          end
          for (int i = 16; i < 24; i++) begin
            if (head[i] != 0) $fatal(1, "ring %0d marker at slot %0d has a timestamp", r, slot);
          end
          for (int i = 32; i < 64; i++) begin
            if (memory_byte(addr + i) != 0) begin
              $fatal(1, "ring %0d marker slot %0d is not zero past the record", r, slot);
            end
          end
          if (count == 0 || channel >= NUM_CHANNELS) begin
            $fatal(1, "ring %0d marker at slot %0d channel %0d count %0d", r, slot, channel, count);
          end
          rec.marker = 1;
          mk.ring = r;
          mk.channel = channel;
          mk.first = seq;
          mk.count = count;
          if (((seq & 64'hFFFF_FFFF) + count) >> 32 != 0) case_count[CASE_MARKER_CARRY]++;
          channel_markers[channel].push_back(mk);
          markers_seen++;
        end else begin
          longint unsigned key = message_key(channel, kind, seq);
          Message m;
          if (!by_key.exists(key)) begin
            $fatal(1, "ring %0d slot %0d holds an unknown record type %0d channel %0d seq %0d", r,
                   slot, kind, channel, seq);
          end
          m = by_key[key];
          if (m.delivered) $fatal(1, "channel %0d seq %0d delivered twice", channel, seq);
          if (m.ring != r) begin
            $fatal(1, "channel %0d seq %0d found in ring %0d, sent to %0d", channel, seq, r,
                   m.ring);
          end
          if (!m.accepted)
            $fatal(1, "channel %0d seq %0d written before it was sent", channel, seq);
          if ((slot + m.slots - m.accept_consumer[r]) > n) begin
            $fatal(1, "channel %0d seq %0d accepted at slot %0d with consumer %0d in %0d slots",
                   channel, seq, slot, m.accept_consumer[r], n);
          end
          for (int s = 0; s < m.slots; s++) begin
            longint unsigned line = ring_base[r] + 64 * ((slot + s) & (n - 1));
            for (int i = 0; i < 64; i++) begin
              if (memory_byte(line + i) != m.bytes[64*s+i]) begin
                $fatal(1, "channel %0d seq %0d byte %0d is %h, sent %h", channel, seq, 64 * s + i,
                       memory_byte(line + i), m.bytes[64*s+i]);
              end
            end
          end
          m.delivered = 1;
          rec.marker  = 0;
          rec.message = m;
          messages_seen++;
          if (m.quiesce_deadline >= 0) begin
            longint unsigned last_slot = (longint'(r) << 32) | 32'(slot + m.slots - 1);
            if (!record_done_cycle.exists(last_slot)
                || record_done_cycle[last_slot] > m.quiesce_deadline) begin
              $fatal(1, "channel %0d seq %0d taken before a quiesce that was reported at %0d, written at %0d",
                     channel, seq, m.quiesce_deadline,
                     record_done_cycle.exists(last_slot) ? record_done_cycle[last_slot] : -1);
            end
          end
        end
        order_key = (longint'(r) << 32) | channel;
        // a session start may restart the sequence space below the last one
        if (ring_last_seq.exists(order_key) && seq < ring_last_seq[order_key]
            && kind != REC_SESSION_START) begin
          $fatal(1, "ring %0d channel %0d seq %0d after %0d", r, channel, seq,
                 ring_last_seq[order_key]);
        end
        ring_last_seq[order_key] = seq;
        got[r].push_back(rec);
        read_ptr[r] += slots;
        records++;
      end
      if (consume && consumer[r] != read_ptr[r]) begin
        set_consumer(r, read_ptr[r]);
      end
    endtask

    // every missing record of a live ring lies in exactly one marker of its channel
    static task automatic reconcile(string phase);
      int undelivered[NUM_RINGS];
      int sent_count [NUM_RINGS];
      foreach (undelivered[r]) begin
        undelivered[r] = 0;
        sent_count[r]  = 0;
      end
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        Message owner[longint unsigned];
        bit covered[longint unsigned];
        bit vanished[int];
        Message session;
        // A session whose start was dropped and never restated must have been replaced by a later
        // dropped start. Nothing of it reaches a ring, its records are only counted.
        session = null;
        foreach (channel_sent[c][i]) begin
          Message m = channel_sent[c][i];
          if (m.kind == REC_SESSION_START) begin
            if (session != null && vanished.exists(session.seq) && m.delivered) begin
              $fatal(1, "%s: channel %0d start %0d lost, start %0d written", phase, c, session.seq,
                     m.seq);
            end
            session = m;
            if (!m.delivered && !m.restated && ring_on[m.ring]) vanished[m.seq] = 1;
          end else if (session != null && vanished.exists(session.seq)) begin
            if (m.delivered) begin
              $fatal(1, "%s: channel %0d seq %0d written after its lost start %0d", phase, c,
                     m.seq, session.seq);
            end
            m.forgotten = 1;
          end
        end
        if (session != null && vanished.exists(session.seq)) begin
          $fatal(1, "%s: channel %0d last start %0d never restated", phase, c, session.seq);
        end
        foreach (channel_sent[c][i]) begin
          Message m = channel_sent[c][i];
          sent_count[m.ring]++;
          if (!m.accepted) $fatal(1, "%s: channel %0d seq %0d never taken", phase, c, m.seq);
          if (!m.delivered) undelivered[m.ring]++;
          for (longint unsigned q = m.seq; q < m.seq + m.count; q++) owner[q] = m;
        end
        foreach (channel_markers[c][i]) begin
          Marker mk = channel_markers[c][i];
          foreach (channel_sent[c][j]) begin
            if (channel_sent[c][j].kind == REC_SESSION_START && channel_sent[c][j].seq > mk.first
                && channel_sent[c][j].seq < mk.first + mk.count) begin
              $fatal(1, "%s: marker of channel %0d [%0d,+%0d) spans the start at %0d", phase, c,
                     mk.first, mk.count, channel_sent[c][j].seq);
            end
          end
          for (longint unsigned q = mk.first; q < mk.first + mk.count; q++) begin
            if (!owner.exists(q)) begin
              $fatal(1, "%s: marker of channel %0d covers seq %0d never sent", phase, c, q);
            end
            if (owner[q].delivered) begin
              $fatal(1, "%s: marker of channel %0d covers delivered seq %0d", phase, c, q);
            end
            if (covered.exists(q)) begin
              $fatal(1, "%s: channel %0d seq %0d in two markers", phase, c, q);
            end
            covered[q] = 1;
          end
        end
        foreach (channel_sent[c][i]) begin
          Message m = channel_sent[c][i];
          if (!m.delivered && !m.forgotten && ring_on[m.ring] && m.kind != REC_SESSION_START) begin
            for (longint unsigned q = m.seq; q < m.seq + m.count; q++) begin
              if (!covered.exists(q)) begin
                $fatal(1, "%s: channel %0d seq %0d neither delivered nor in a marker", phase, c, q);
              end
            end
          end
        end
      end
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_status[r].dropped - dropped_base[r] != undelivered[r]) begin
          $fatal(1, "%s: ring %0d dropped %0d, expected %0d of %0d", phase, r,
                 ring_status[r].dropped - dropped_base[r], undelivered[r], sent_count[r]);
        end
      end
    endtask

    static function automatic void clear_phase();
      sent.delete();
      by_key.delete();
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        channel_sent[c].delete();
        channel_markers[c].delete();
      end
      ring_last_seq.delete();
      for (int r = 0; r < NUM_RINGS; r++) begin
        got[r].delete();
        dropped_base[r] = ring_status[r].dropped;
      end
    endfunction

    static task automatic wait_sent();
      while (send_queue.size() != 0 || current != null) @(posedge clk);
    endtask

    static function automatic bit bus_idle();
      return outstanding == 0 && !axi_awvalid && !axi_wvalid && address_queue.size() == 0;
    endfunction

    // read every ring to the end until nothing more arrives
    static task automatic drain(int quiet_cycles);
      int quiet = 0;
      wait_sent();
      while (quiet < quiet_cycles) begin
        bit moved = 0;
        @(posedge clk);
        for (int r = 0; r < NUM_RINGS; r++) begin
          if (ring_log2[r] != 0 && ring_on[r]
              && (ring_status[r].producer != read_ptr[r] || consumer[r] != read_ptr[r])) begin
            read_ring(r, 1, 1 << 30);
            moved = 1;
          end
        end
        if (moved || !bus_idle() || quiesce_pending >= 0 || quiesce_request >= 0) quiet = 0;
        else quiet++;
      end
    endtask

    static task automatic wait_idle(int quiet_cycles);
      int quiet = 0;
      wait_sent();
      while (quiet < quiet_cycles) begin
        @(posedge clk);
        if (bus_idle()) quiet++;
        else quiet = 0;
      end
    endtask

    static task automatic pulse_ack(logic [NUM_RINGS-1:0] mask);
      ack_request = ack_request | mask;
      repeat (2) @(posedge clk);
    endtask

    static function automatic Message random_message();
      int c = $urandom_range(RANDOM_CHANNELS - 1);
      int pick = $urandom_range(99);
      int len;
      if ($urandom_range(99) < 3) begin
        channel_ring[c] = $urandom_range(RANDOM_RINGS);
      end
      if ($urandom_range(99) < 50) len = $urandom_range(32);
      else if ($urandom_range(99) < 85) len = $urandom_range(300);
      else if ($urandom_range(99) < 95) len = $urandom_range(2000);
      else len = 9000;
      if (pick < 5) return make_message(channel_ring[c], c, REC_LOST, 0, $urandom_range(1, 3));
      // a second session start at the same sequence would not be told apart
      if (pick < 8 && by_key.exists(message_key(c, REC_SESSION_START, next_seq[c]))) pick = 8;
      if (pick < 8) return make_message(channel_ring[c], c, REC_SESSION_START, 0, 0);
      return make_message(channel_ring[c], c, REC_MESSAGE, len, 0);
    endfunction

    static task automatic generate_traffic(int messages);
      for (int i = 0; i < messages && !stop_traffic; i++) begin
        Message m;
        while (send_queue.size() >= 4 && !stop_traffic) @(posedge clk);
        m = random_message();
        register_message(m);
        send_queue.push_back(m);
        if ($urandom_range(999) == 0) valid_percent = $urandom_range(30, 100);
      end
      traffic_done = 1;
    endtask

    static task automatic software(int period_max);
      int period = 10;
      while (!traffic_done && !stop_traffic) begin
        repeat (period) @(posedge clk);
        for (int r = 0; r < RANDOM_RINGS; r++) begin
          if ($urandom_range(99) < 60) read_ring(r, 1, $urandom_range(1, 40));
        end
        if (ring_status[0].irq) pulse_ack(16'h0001);
        if ($urandom_range(99) < 5) period = $urandom_range(1, period_max);
      end
    endtask

    static task automatic setup_random_rings();
      for (int r = 0; r < NUM_RINGS; r++) configure_ring(r, 0, 0);
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_log2[r] = 0;
        forget_ring(r);
      end
      configure_ring(0, 12, 1);
      configure_ring(1, 12, 1);
      configure_ring(2, 13, 1);
      configure_ring(3, 14, 1);
      configure_ring(4, 12, 1);
      configure_ring(5, 16, 1);
      configure_ring(DISABLED_RING, 12, 0);
      cfg_request[0].irq_count   = 16'd8;
      cfg_request[0].irq_time_us = 24'd3;
      for (int c = 0; c < RANDOM_CHANNELS; c++) channel_ring[c] = c % RANDOM_RINGS;
    endtask

    static task automatic wait_interrupt(int r, int limit);
      int waited = 0;
      while (!ring_status[r].irq) begin
        @(posedge clk);
        if (++waited > limit) $fatal(1, "ring %0d interrupt missing after %0d cycles", r, limit);
      end
    endtask

    // single-slot messages back to back, a share of them into a full ring and a disabled one
    static task automatic generate_stream(int messages);
      for (int i = 0; i < messages; i++) begin
        Message m;
        int pick = $urandom_range(99);
        int r = (pick < 40) ? 3 : (pick < 80) ? 5 : (pick < 90) ? 1 : DISABLED_RING;
        while (send_queue.size() >= 4) @(posedge clk);
        m = make_message(r, $urandom_range(RANDOM_CHANNELS - 1), REC_MESSAGE, $urandom_range(32),
                         0);
        register_message(m);
        send_queue.push_back(m);
      end
      traffic_done = 1;
    endtask

    static task automatic stream_software();
      while (!traffic_done) begin
        repeat (8) @(posedge clk);
        read_ring(3, 1, 1 << 30);
        read_ring(5, 1, 1 << 30);
      end
    endtask

    // the input keeps one beat per cycle while one ring is full and another disabled
    static task automatic throughput_phase(int messages);
      awready_percent = 100;
      wready_percent = 100;
      response_latency_max = 16;
      valid_percent = 100;
      traffic_done = 0;
      stall_cycles = 0;
      fork
        generate_stream(messages);
        stream_software();
        begin
          repeat (50) @(posedge clk);
          measure_stall = 1;
        end
      join
      measure_stall = 0;
      if (stall_cycles != 0) $fatal(1, "throughput: input stalled %0d cycles", stall_cycles);
      drain(3000);
      reconcile("throughput");
      $display("throughput: %0d records without a stall", messages);
    endtask

    static task automatic quiesce_traffic();
      while (!traffic_done && !stop_traffic) begin
        repeat ($urandom_range(300, 3000)) @(posedge clk);
        if (quiesce_pending < 0 && quiesce_request < 0) begin
          quiesce_request = $urandom_range(RANDOM_CHANNELS - 1);
        end
      end
    endtask

    static task automatic random_phase(string name, int messages, int period_max);
      int reports = quiesce_reports;
      stop_traffic  = 0;
      traffic_done  = 0;
      valid_percent = 100;
      fork
        generate_traffic(messages);
        software(period_max);
        quiesce_traffic();
      join
      drain(3000);
      if (quiesce_pending >= 0 || quiesce_request >= 0) begin
        $fatal(1, "%s: quiesce of channel %0d never reported", name, quiesce_pending);
      end
      if (quiesce_reports == reports) $fatal(1, "%s: no quiesce ran", name);
      reconcile(name);
      $display(
          "%s: %0d records sent, %0d messages and %0d markers read, %0d wraps, %0d outstanding at most",
          name, sent.size(), messages_seen, markers_seen, wraps, max_outstanding);
    endtask

    static function automatic void compare_ring(int r, string step);
      int i = 0;
      if (got[r].size() != expected[r].size()) begin
        $fatal(1, "%s: ring %0d holds %0d records, model %0d", step, r, got[r].size(),
               expected[r].size());
      end
      // markers flushed together may land in either order
      while (i < got[r].size()) begin
        if (expected[r][i].marker) begin
          int j = i;
          while (j < got[r].size() && expected[r][j].marker) j++;
          for (int k = i; k < j; k++) begin
            bit found = 0;
            if (!got[r][k].marker) $fatal(1, "%s: ring %0d record %0d is not a marker", step, r, k);
            for (int e = i; e < j; e++) begin
              if (expected[r][e].channel == got[r][k].channel && expected[r][e].seq == got[r][k].seq
                  && expected[r][e].count == got[r][k].count
                  && expected[r][e].start == got[r][k].start) begin
                found = 1;
              end
            end
            if (!found) begin
              $fatal(1, "%s: ring %0d marker channel %0d seq %0d count %0d start %0d not in the model",
                     step, r, got[r][k].channel, got[r][k].seq, got[r][k].count, got[r][k].start);
            end
          end
          i = j;
        end else begin
          if (got[r][i].marker || got[r][i].message != expected[r][i].message) begin
            $fatal(1, "%s: ring %0d record %0d is channel %0d seq %0d, model channel %0d seq %0d",
                   step, r, i, got[r][i].channel, got[r][i].seq, expected[r][i].channel,
                   expected[r][i].seq);
          end
          i++;
        end
      end
      if (ring_status[r].dropped - dropped_base[r] != model_dropped[r]) begin
        $fatal(1, "%s: ring %0d dropped %0d, model %0d", step, r,
               ring_status[r].dropped - dropped_base[r], model_dropped[r]);
      end
    endfunction

    static task automatic check_rings(string step);
      wait_idle(200);
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_log2[r] != 0 && ring_on[r]) begin
          read_ring(r, 0, 1 << 30);
          compare_ring(r, step);
        end
      end
    endtask

    static task automatic send_spaced(int r, int channel, int msg_len, int gap);
      Message m = make_message(r, channel, REC_MESSAGE, msg_len, 0);
      register_message(m);
      send_queue.push_back(m);
      wait_sent();
      repeat (gap) @(posedge clk);
      model_flush();
    endtask

    static task automatic consumer_step(int r, int unsigned value);
      set_consumer(r, value);
      repeat (100) @(posedge clk);
      model_flush();
    endtask

    static task automatic directed_setup();
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_log2[r] = 0;
        configure_ring(r, 0, 0);
      end
      @(posedge clk);
      for (int r = 0; r < NUM_RINGS; r++) forget_ring(r);
      repeat (4) @(posedge clk);
      clear_phase();
      model_clear();
      acked.delete();
      valid_percent = 100;
      awready_percent = 100;
      wready_percent = 100;
      response_latency_max = 20;
    endtask

    // two channels fill one ring, then markers follow the consumer
    static task automatic test_full_ring();
      int a = 100;
      int b = 101;
      int other = 102;
      directed_setup();
      configure_ring(9, 12, 1);
      configure_ring(10, 14, 1);
      repeat (4) @(posedge clk);
      model_on = 1;

      for (int i = 0; i < 34; i++) begin
        send_spaced(9, a, $urandom_range(32), 30);
        send_spaced(9, b, $urandom_range(32), 30);
      end
      check_rings("full ring fill");
      if (model_dropped[9] != 4) $fatal(1, "full ring: model dropped %0d", model_dropped[9]);

      consumer_step(9, 2);
      check_rings("full ring two markers");

      send_spaced(9, a, 10, 30);
      send_spaced(9, a, 10, 30);
      send_spaced(9, b, 10, 30);
      check_rings("full ring ranges grow");

      consumer_step(9, 4);
      send_spaced(9, a, 40, 30);
      check_rings("full ring two-slot drop");

      // back-to-back first beats leave the flush engine no slot, so the message writes the marker
      consumer_step(9, 8);
      check_rings("full ring flush");
      send_spaced(9, b, 10, 30);
      send_spaced(9, b, 10, 30);
      send_spaced(9, b, 10, 30);
      send_spaced(9, b, 10, 30);
      send_spaced(9, b, 10, 30);
      check_rings("full ring refill");
      valid_percent = 100;
      for (int i = 0; i < 24; i++) begin
        Message m = make_message(10, other, REC_MESSAGE, 10, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      begin
        Message m = make_message(9, b, REC_MESSAGE, 10, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      repeat (6) @(posedge clk);
      set_consumer(9, 12);
      wait_sent();
      repeat (100) @(posedge clk);
      model_flush();
      check_rings("full ring marker with message");

      // a channel moving to another ring while its range waits
      for (int i = 0; i < 5; i++) send_spaced(9, a, 10, 30);
      check_rings("other ring setup");
      send_spaced(10, a, 10, 30);
      check_rings("other ring full, range grows");
      for (int i = 0; i < 24; i++) begin
        Message m = make_message(10, other, REC_MESSAGE, 10, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      begin
        Message m = make_message(10, a, REC_MESSAGE, 10, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      repeat (6) @(posedge clk);
      set_consumer(9, consumer[9] + 5);
      wait_sent();
      repeat (100) @(posedge clk);
      model_flush();
      check_rings("other ring marker with message");

      drain(500);
      model_on = 0;
      reconcile("full ring");
      $display("full ring: %0d markers", markers_seen);
    endtask

    static function automatic void queue_record(int r, int channel);
      Message m = make_message(r, channel, REC_MESSAGE, 10, 0);
      register_message(m);
      send_queue.push_back(m);
    endfunction

    static task automatic send_record(int r, int channel, logic [7:0] kind, int gap);
      Message m = make_message(r, channel, kind, 10, 2);
      register_message(m);
      send_queue.push_back(m);
      wait_sent();
      repeat (gap) @(posedge clk);
      model_flush();
    endtask

    // a session start, then single-slot messages, until the ring has dropped `dropped` of them
    static task automatic fill_session(int r, int channel, longint unsigned first, int dropped);
      int dropped_before = model_dropped[r];
      next_seq[channel] = first;
      send_record(r, channel, REC_SESSION_START, 4);
      while (model_dropped[r] - dropped_before < dropped) send_spaced(r, channel, 10, 4);
    endtask

    static task automatic new_session(int r, int channel, longint unsigned first, int messages);
      next_seq[channel] = first;
      send_record(r, channel, REC_SESSION_START, 4);
      for (int i = 0; i < messages; i++) send_spaced(r, channel, 10, 4);
    endtask

    // the record `back` places before the end of what was read from ring r, as the interface gives it
    static function automatic void expect_record(string step, int r, int back, int channel, bit start,
                                                 longint unsigned seq, longint unsigned count);
      Record g;
      if (got[r].size() < back) $fatal(1, "%s: ring %0d holds only %0d records", step, r, got[r].size());
      g = got[r][got[r].size()-back];
      if (!g.marker || g.channel != channel || g.start != start || g.seq != seq || g.count != count)
      begin
        $fatal(1, "%s: ring %0d record -%0d is marker %0d start %0d channel %0d seq %0d count %0d", step,
               r, back, g.marker, g.start, g.channel, g.seq, g.count);
      end
    endfunction

    // A full ring across session changes. The ring gets the old session's range, the restated
    // start and the new session's range, whether the new session restarts below or above.
    static task automatic test_session_change();
      int a = 130;
      int b = 131;
      int c = 132;
      int d = 133;
      int other = 134;
      longint unsigned dropped_end;
      directed_setup();
      configure_ring(9, 12, 1);
      configure_ring(10, 14, 1);
      repeat (4) @(posedge clk);
      model_on = 1;

      // start and 1000 to 1062 fill the 64 slots, 1063 to 1069 are dropped
      fill_session(9, a, 1000, 7);
      new_session(9, a, 500, 3);
      check_rings("session below, full");
      consumer_step(9, 64);
      check_rings("session below");
      expect_record("session below", 9, 3, a, 0, 1063, 7);
      expect_record("session below", 9, 2, a, 1, 500, 0);
      expect_record("session below", 9, 1, a, 0, 500, 3);

      // the new session above the old one claims nothing between them
      fill_session(9, b, 1000, 4);
      dropped_end = next_seq[b];
      new_session(9, b, 5000, 3);
      check_rings("session above, full");
      consumer_step(9, 128);
      check_rings("session above");
      expect_record("session above", 9, 3, b, 0, dropped_end - 4, 4);
      expect_record("session above", 9, 2, b, 1, 5000, 0);
      expect_record("session above", 9, 1, b, 0, 5000, 3);

      // two sessions start while the ring stays full, the one between leaves no record
      fill_session(9, d, 200, 2);
      dropped_end = next_seq[d];
      new_session(9, d, 100, 2);
      new_session(9, d, 7000, 2);
      check_rings("two session changes, full");
      consumer_step(9, 192);
      check_rings("two session changes");
      expect_record("two session changes", 9, 3, d, 0, dropped_end - 2, 2);
      expect_record("two session changes", 9, 2, d, 1, 7000, 0);
      expect_record("two session changes", 9, 1, d, 0, 7000, 2);

      // A record meets three owed records as its ring gets room. Back-to-back records on another
      // ring keep the flush engine out, so the record writes them, one per cycle, and the records
      // behind it wait.
      fill_session(9, c, 300, 3);
      dropped_end = next_seq[c];
      new_session(9, c, 50, 2);
      check_rings("owed ahead of a record, full");
      for (int i = 0; i < 8; i++) queue_record(10, other);
      queue_record(9, c);
      for (int i = 0; i < 4; i++) queue_record(10, other);
      repeat (3) @(posedge clk);
      set_consumer(9, 256);
      wait_sent();
      repeat (100) @(posedge clk);
      model_flush();
      check_rings("owed ahead of a record");
      expect_record("owed ahead of a record", 9, 4, c, 0, dropped_end - 3, 3);
      expect_record("owed ahead of a record", 9, 3, c, 1, 50, 0);
      expect_record("owed ahead of a record", 9, 2, c, 0, 50, 2);
      if (got[9][got[9].size()-1].marker || got[9][got[9].size()-1].seq != 52) begin
        $fatal(1, "owed ahead of a record: message 52 is not last in ring 9");
      end

      // the channel moves to a ring with room while its old ring is full
      fill_session(9, c, 400, 2);
      new_session(9, c, 20, 1);
      send_spaced(10, c, 10, 4);
      check_rings("owed, other ring full");
      for (int i = 0; i < 8; i++) queue_record(10, other);
      queue_record(10, c);
      for (int i = 0; i < 4; i++) queue_record(10, other);
      repeat (3) @(posedge clk);
      set_consumer(9, 320);
      wait_sent();
      repeat (100) @(posedge clk);
      model_flush();
      check_rings("owed, other ring");
      expect_record("owed, other ring", 9, 2, c, 1, 20, 0);
      expect_record("owed, other ring", 9, 1, c, 0, 20, 2);

      drain(500);
      model_on = 0;
      reconcile("session change");
      $display("session change: %0d markers", markers_seen);
    endtask

    static task automatic await_report(string step, int reports, int limit);
      int waited = 0;
      while (quiesce_reports == reports) begin
        @(posedge clk);
        if (++waited > limit) $fatal(1, "%s: no quiesce report after %0d cycles", step, limit);
      end
    endtask

    // A quiesce is reported only once the records taken before it are written and their
    // responses have returned, and a full ring's owed records do not hold it back.
    static task automatic test_quiesce();
      int q = 140;
      int z = 141;
      int reports;
      directed_setup();
      configure_ring(9, 14, 1);
      configure_ring(10, 12, 1);
      repeat (4) @(posedge clk);
      model_on = 1;

      awready_percent = 0;
      wready_percent = 0;
      for (int i = 0; i < 3; i++) queue_record(9, q);
      wait_sent();
      reports = quiesce_reports;
      quiesce_request = q;
      while (quiesce_request >= 0) @(posedge clk);
      repeat (3000) @(posedge clk);
      if (quiesce_reports != reports) $fatal(1, "quiesce: reported before any record was written");
      awready_percent = 100;
      wready_percent = 100;
      hold_responses = 1;
      repeat (1000) @(posedge clk);
      if (outstanding == 0) $fatal(1, "quiesce: the records were not written");
      if (quiesce_reports != reports) $fatal(1, "quiesce: reported before the write responses");
      hold_responses = 0;
      await_report("quiesce", reports, 2000);
      check_rings("quiesce written");

      for (int i = 0; i < 68; i++) send_spaced(10, z, 10, 4);
      check_rings("quiesce, ring full");
      if (model_dropped[10] == 0) $fatal(1, "quiesce: ring 10 never filled");
      reports = quiesce_reports;
      quiesce_request = z;
      await_report("quiesce, ring full", reports, 2000);
      consumer_step(10, 64);
      check_rings("quiesce, ring full after");

      drain(500);
      model_on = 0;
      reconcile("quiesce");
      $display("quiesce: %0d reports", quiesce_reports);
    endtask

    // Two records meet three owed records each as their ring gets room, one right behind the
    // other, and the quiesce report comes two cycles after the second is taken. Both decisions
    // repeat twice, so the rows of the second reach staging at the end of the settle time.
    static task automatic test_quiesce_repeats();
      int first = 150;
      int second = 151;
      int other = 152;
      int reports;
      longint unsigned first_end;
      longint unsigned second_start;
      directed_setup();
      configure_ring(9, 12, 1);
      configure_ring(10, 14, 1);
      repeat (4) @(posedge clk);
      model_on = 1;

      fill_session(9, first, 300, 3);
      first_end = next_seq[first];
      new_session(9, first, 50, 2);
      second_start = next_seq[second];
      for (int i = 0; i < 3; i++) send_spaced(9, second, 10, 4);
      new_session(9, second, 70, 2);
      check_rings("quiesce behind repeats, full");

      awready_percent = 30;
      for (int i = 0; i < 8; i++) queue_record(10, other);
      queue_record(9, first);
      queue_record(10, second);
      repeat (3) @(posedge clk);
      set_consumer(9, 64);
      while (send_queue.size() != 0) @(negedge clk);
      reports = quiesce_reports;
      quiesce_request = second;
      await_report("quiesce behind repeats", reports, 4000);
      awready_percent = 100;
      repeat (100) @(posedge clk);
      model_flush();
      check_rings("quiesce behind repeats");
      expect_record("quiesce behind repeats", 9, 7, first, 0, first_end - 3, 3);
      expect_record("quiesce behind repeats", 9, 6, first, 1, 50, 0);
      expect_record("quiesce behind repeats", 9, 5, first, 0, 50, 2);
      expect_record("quiesce behind repeats", 9, 3, second, 0, second_start, 3);
      expect_record("quiesce behind repeats", 9, 2, second, 1, 70, 0);
      expect_record("quiesce behind repeats", 9, 1, second, 0, 70, 2);
      if (got[10][got[10].size()-1].marker || got[10][got[10].size()-1].seq != 72) begin
        $fatal(1, "quiesce behind repeats: message 72 is not last in ring 10");
      end

      drain(500);
      model_on = 0;
      reconcile("quiesce behind repeats");
    endtask

    // a waiting range is written within a bound under back-to-back single-beat records
    static task automatic test_flush_bound();
      int a = 120;
      int other = 121;
      longint start;
      directed_setup();
      // the ring after the full one stays disabled, so a flush that read its state would drop the range
      configure_ring(9, 12, 1);
      configure_ring(8, 16, 1);
      repeat (4) @(posedge clk);
      model_on = 1;

      for (int i = 0; i < 70; i++) send_spaced(9, a, 10, 4);
      check_rings("flush bound fill");
      if (model_dropped[9] == 0) $fatal(1, "flush bound: ring 9 never filled");

      valid_percent = 100;
      for (int i = 0; i < 400; i++) begin
        Message m = make_message(8, other, REC_MESSAGE, $urandom_range(32), 0);
        register_message(m);
        send_queue.push_back(m);
      end
      repeat (40) @(posedge clk);
      watch_cycle = -1;
      watch_ring = 9;
      set_consumer(9, 8);
      start = cycle;
      wait_sent();
      watch_ring = -1;
      if (watch_cycle < 0 || watch_cycle - start > FLUSH_BOUND_CYCLES) begin
        $fatal(1, "flush bound: ring 9 marker written %0d cycles after space returned",
               watch_cycle < 0 ? -1 : watch_cycle - start);
      end
      repeat (100) @(posedge clk);
      model_flush();
      check_rings("flush bound marker");
      drain(500);
      model_on = 0;
      reconcile("flush bound");
      $display("flush bound: marker after %0d cycles", watch_cycle - start);
    endtask

    // Records on four rings at once, then single-slot records spread over three more rings, so a
    // data burst is always waiting. Every write-back must leave once its wait behind the bursts
    // ends, also when another ring's write-back is served in the same cycle.
    static task automatic test_writeback_wait();
      directed_setup();
      response_latency_max = 4;
      for (int r = 0; r < 8; r += 2) configure_ring(r, 12, 1);
      for (int r = 9; r < 14; r += 2) configure_ring(r, 20, 1);
      repeat (4) @(posedge clk);
      model_on = 1;

      for (int r = 0; r < 8; r += 2) begin
        Message m = make_message(r, 140 + r, REC_MESSAGE, 16, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      for (int i = 0; i < 3000; i++) begin
        Message m = make_message(9 + 2 * $urandom_range(2), 150, REC_MESSAGE, $urandom_range(32), 0);
        register_message(m);
        send_queue.push_back(m);
      end
      writeback_lag_peak = 0;
      check_writeback_lag = 1;
      wait_sent();
      check_writeback_lag = 0;
      model_flush();
      check_rings("write-back wait");
      model_on = 0;
      $display("write-back wait: producer written back within %0d cycles", writeback_lag_peak);
    endtask

    // a disabled ring counts and discards, and enabling restarts it at zero
    static task automatic test_disabled_ring();
      directed_setup();
      configure_ring(10, 12, 1);
      configure_ring(11, 12, 1);
      repeat (4) @(posedge clk);
      model_on = 1;
      for (int i = 0; i < 5; i++) send_spaced(11, 200, 100, 20);
      check_rings("disabled ring before");
      if (ring_status[11].producer != model_reserved[11]) begin
        $fatal(1, "disabled ring: producer %0d before disable", ring_status[11].producer);
      end

      // staged bursts of a ring disabled behind a stalled bus are dropped unwritten
      awready_percent = 0;
      wready_percent  = 0;
      for (int i = 0; i < 6; i++) begin
        Message m = make_message(10 + i % 2, 200 + i % 2, REC_MESSAGE, 10, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      wait_sent();
      repeat (20) @(posedge clk);
      ring_closing[11] = 1;
      ring_on[11] = 0;
      cfg_request[11].enable = 1'b0;
      repeat (4) @(posedge clk);
      awready_percent = 100;
      wready_percent  = 100;
      wait_idle(100);
      ring_closing[11] = 0;
      for (int i = 0; i < 4; i++) send_spaced(11, 200, 10, 20);
      wait_idle(100);
      if (ring_status[11].dropped - dropped_base[11] != model_dropped[11]) begin
        $fatal(1, "disabled ring: dropped %0d, model %0d",
               ring_status[11].dropped - dropped_base[11], model_dropped[11]);
      end

      forget_ring(11);
      expected[11].delete();
      model_reserved[11] = 0;
      cfg_request[11].enable = 1'b1;
      cfg_request[11].consumer = 32'd0;
      repeat (2) @(posedge clk);
      ring_on[11] = 1;
      if (ring_status[11].producer != 0) begin
        $fatal(1, "disabled ring: producer %0d after enable", ring_status[11].producer);
      end
      for (int i = 0; i < 3; i++) send_spaced(11, 200, 10, 20);
      check_rings("disabled ring after");
      if (ring_status[11].producer != 3) begin
        $fatal(1, "disabled ring: producer %0d after restart", ring_status[11].producer);
      end
      model_on = 0;
      $display("disabled ring: %0d dropped", ring_status[11].dropped - dropped_base[11]);
    endtask

    // eight disable and enable cycles while the ring's old writes await their responses
    static task automatic test_restart_outstanding();
      int r = 11;
      directed_setup();
      configure_ring(r, 12, 1);
      repeat (4) @(posedge clk);
      model_on = 1;
      for (int i = 0; i < 3; i++) send_spaced(r, 210, 10, 20);
      check_rings("restart outstanding before");

      hold_responses = 1;
      for (int i = 0; i < 4; i++) begin
        Message m = make_message(r, 210, REC_MESSAGE, 10, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      wait_sent();
      repeat (60) @(posedge clk);
      if (outstanding == 0) $fatal(1, "restart outstanding: no write awaits its response");

      ring_closing[r] = 1;
      ring_on[r] = 0;
      for (int i = 0; i < 8; i++) begin
        cfg_request[r].enable = 1'b0;
        repeat (4) @(posedge clk);
        cfg_request[r].enable = 1'b1;
        repeat (4) @(posedge clk);
      end
      cfg_request[r].enable = 1'b0;
      repeat (4) @(posedge clk);
      hold_responses = 0;
      wait_idle(200);
      ring_closing[r] = 0;

      forget_ring(r);
      expected[r].delete();
      model_reserved[r] = 0;
      cfg_request[r].enable = 1'b1;
      cfg_request[r].consumer = 32'd0;
      repeat (2) @(posedge clk);
      ring_on[r] = 1;
      if (ring_status[r].producer != 0) begin
        $fatal(1, "restart outstanding: producer %0d after enable", ring_status[r].producer);
      end
      for (int i = 0; i < 3; i++) send_spaced(r, 210, 10, 20);
      check_rings("restart outstanding after");
      if (ring_status[r].producer != 3) begin
        $fatal(1, "restart outstanding: producer %0d after restart", ring_status[r].producer);
      end
      model_on = 0;
      $display("restart outstanding: old writes ignored after eight restarts");
    endtask

    // an error response stops the ring once, and enable restarts it
    static task automatic test_write_error();
      int unsigned frozen;
      int pulses;
      directed_setup();
      configure_ring(12, 12, 1);
      configure_ring(13, 12, 1);
      repeat (4) @(posedge clk);
      model_on = 1;
      for (int i = 0; i < 3; i++) send_spaced(12, 300, 10, 20);
      check_rings("error before");

      pulses = write_error_pulses;
      inject_error[12] = 1;
      response_latency_max = 60;
      awready_percent = 20;
      for (int i = 0; i < 8; i++) begin
        Message m = make_message(12, 300, REC_MESSAGE, 100, 0);
        register_message(m);
        send_queue.push_back(m);
        m = make_message(13, 301, REC_MESSAGE, 10, 0);
        register_message(m);
        send_queue.push_back(m);
      end
      wait_idle(200);
      if (!ring_status[12].stopped) $fatal(1, "write error: ring not stopped");
      if (write_error_pulses - pulses != 1) begin
        $fatal(1, "write error: %0d pulses", write_error_pulses - pulses);
      end
      if (ring_status[12].stopped != 1 || ring_status[13].stopped != 0) begin
        $fatal(1, "write error: wrong ring stopped");
      end
      awready_percent = 100;
      frozen = ring_status[12].producer;
      if (frozen != 3) $fatal(1, "write error: producer %0d passes the failed write", frozen);
      ring_stopped_seen[12] = 1;
      dropped_base[12] = ring_status[12].dropped;

      for (int i = 0; i < 3; i++) send_spaced(12, 300, 10, 20);
      wait_idle(100);
      if (ring_status[12].producer != frozen) $fatal(1, "write error: producer moved when stopped");
      if (ring_status[12].dropped - dropped_base[12] != 3) begin
        $fatal(1, "write error: dropped %0d when stopped",
               ring_status[12].dropped - dropped_base[12]);
      end
      read_ring(13, 0, 1 << 30);
      if (got[13].size() != 8) $fatal(1, "write error: other ring holds %0d", got[13].size());

      // software clears and sets enable
      cfg_request[12].enable = 1'b0;
      ring_on[12] = 0;
      repeat (2) @(posedge clk);
      forget_ring(12);
      cfg_request[12].enable   = 1'b1;
      cfg_request[12].consumer = 32'd0;
      repeat (2) @(posedge clk);
      ring_on[12] = 1;
      if (ring_status[12].stopped || ring_status[12].producer != 0) begin
        $fatal(1, "write error: enable left stopped %0d producer %0d", ring_status[12].stopped,
               ring_status[12].producer);
      end
      model_clear();
      response_latency_max = 20;
      for (int i = 0; i < 3; i++) send_spaced(12, 300, 10, 20);
      wait_idle(100);
      if (ring_status[12].producer != 3) begin
        $fatal(1, "write error: producer %0d after restart", ring_status[12].producer);
      end
      model_on = 0;
      $display("write error: ring stopped at producer %0d and restarted", frozen);
    endtask

    // interrupt moderation by count and by time
    static task automatic test_interrupts();
      longint done;
      longint rise;
      directed_setup();
      configure_ring(14, 12, 1);
      cfg_request[14].irq_count = 16'd4;
      repeat (4) @(posedge clk);
      response_latency_max = 40;

      for (int round = 0; round < 2; round++) begin
        int unsigned base = ring_status[14].producer;
        for (int i = 0; i < 3; i++) send_spaced(14, 400, 10, 10);
        wait_idle(200);
        if (ring_status[14].irq) $fatal(1, "interrupt after 3 of 4 records");
        send_spaced(14, 400, 10, 0);
        wait_interrupt(14, 2000);
        rise = cycle;
        done = record_done_cycle[(longint'(14)<<32)|(base+3)];
        if (rise < done + 1 || rise > done + 8) begin
          $fatal(1, "count interrupt at %0d, fourth record done at %0d", rise, done);
        end
        pulse_ack(16'h4000);
        @(posedge clk);
        if (ring_status[14].irq) $fatal(1, "interrupt still set after acknowledge");
      end

      cfg_request[14].irq_count   = 16'd0;
      cfg_request[14].irq_time_us = 24'd2;
      repeat (2) @(posedge clk);
      for (int round = 0; round < 2; round++) begin
        int unsigned base = ring_status[14].producer;
        send_spaced(14, 400, 10, 0);
        wait_interrupt(14, 4 * CYCLES_PER_US);
        rise = cycle;
        done = record_done_cycle[(longint'(14)<<32)|base];
        if (rise < done + 2 * CYCLES_PER_US || rise > done + 2 * CYCLES_PER_US + 8) begin
          $fatal(1, "time interrupt at %0d, record done at %0d", rise, done);
        end
        pulse_ack(16'h4000);
        repeat (3 * CYCLES_PER_US) @(posedge clk);
        if (ring_status[14].irq) $fatal(1, "time interrupt without a new record");
      end

      // a record completed with IRQ_COUNT and IRQ_TIME at zero starts no timer, so the busy
      // line falls once the writes are done and stays low
      cfg_request[14].irq_time_us = 24'd0;
      repeat (2) @(posedge clk);
      send_spaced(14, 400, 10, 0);
      wait_idle(100);
      for (int i = 0; i < 3 * CYCLES_PER_US; i++) begin
        @(posedge clk);
        if (busy) $fatal(1, "block busy after a record with IRQ_COUNT and IRQ_TIME zero");
        if (ring_status[14].irq) $fatal(1, "interrupt with IRQ_COUNT and IRQ_TIME zero");
      end

      // once every interrupt is acknowledged, an enabled ring with nothing to write lets the
      // clock stop
      pulse_ack('1);
      wait_idle(100);
      if (busy) $fatal(1, "block busy with ring 14 enabled, acknowledged and idle");
      $display("interrupts: count and time moderation");
    endtask

  endclass

endmodule
