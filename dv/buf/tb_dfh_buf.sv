module tb_dfh_buf;

  import dfh_pkg::*;

  localparam int DECISION_DELAY = 2;
  localparam int HOLD_LEAD = 3;
  localparam int CELL_MARGIN = 8;
  localparam int PORT_OUTSTANDING = 200;
  localparam int WRITTEN_LIMIT = 64;
  localparam int INIT_LIMIT = 8192;
  localparam longint WATCHDOG_CYCLES = 4_000_000;
  localparam int RATE_WINDOW = 4000;
  localparam int RATE_MIN_PERMILLE = 980;
  localparam int BANK_CELLS = NUM_CELLS / NUM_BANKS;
  localparam int WAKE_FREE_CELLS = 256;
  localparam int MIN_AWAKE_BANKS = 2;
  localparam int SHORT_LIMIT = 8;
  localparam int CALM_HOLD = 500;
  localparam int EAGER_HOLD = 64;
  localparam int QUIET_LIMIT = 64;
  localparam int QUIET_CYCLES = 200;

  // payload length mixes
  localparam int LEN_MIXED = 0;
  localparam int LEN_MIN = 1;
  localparam int LEN_BIG = 2;

  class packet_c;
    int id;
    int port;
    logic [TAG_W-1:0] tag;
    int first_cell;
    int len;
    int cells;
    item_header_t header;
    byte unsigned payload[];
    longint eligible_cycle;
    longint done_cycle;
    bit done;
    bit discard;
  endclass

  logic clk;
  logic rst_n;
  logic init_done;
  logic cell_valid;
  logic [CELL_W-1:0] offer_cell;
  logic cell_take;
  logic hold_valid;
  hold_entry_t hold;
  logic [NUM_PORTS-1:0] port_valid;
  logic [NUM_PORTS-1:0] port_ready;
  logic [NUM_PORTS-1:0][TAG_W-1:0] port_tag;
  logic [NUM_PORTS-1:0][ROW_W-1:0] port_data;
  logic [NUM_PORTS-1:0] port_last;
  logic [CELL_W-1:0] written_cell;
  logic written;
  logic deq_valid;
  logic deq_ready;
  logic [CELL_W-1:0] deq_cell;
  logic deq_discard;
  logic rel_valid;
  logic rel_ready;
  logic [CELL_W-1:0] rel_cell;
  item_header_t rel_header;
  logic [ROW_W-1:0] rel_data;
  logic rel_last;
  logic free_valid;
  cell_free_t free;
  logic [NUM_BANKS-1:0] bank_sleep;
  logic [NUM_BANKS-1:0][CELL_W-BANK_W:0] bank_cells;
  logic [NUM_BANKS-1:0] bank_wake_req;

  // The unit runs on a clock that is gated like the power manager does it, open for busy,
  // requests and a random share of idle cycles.
  logic gating;
  logic unit_busy;
  logic unit_request;
  logic idle_open;
  logic unit_clk_en;
  logic dut_clk;
  longint gated_cycles;

  // as in dfh_top, a new bank sleep opens the unit clock a cycle later
  logic [NUM_BANKS-1:0] sleep_seen;
  logic sleep_wake;

  assign unit_request = cell_take || hold_valid || (port_valid != '0) || deq_valid;
  assign unit_clk_en  = !gating || !rst_n || unit_busy || unit_request || idle_open || sleep_wake;

  dfh_clk_gate u_gate (
      .i_clk      (clk),
      .i_enable   (unit_clk_en),
      .i_test_mode(1'b0),
      .o_clk      (dut_clk)
  );

  always @(posedge clk) begin
    idle_open <= ($urandom_range(0, 99) < 20);
    sleep_seen <= bank_sleep;
    sleep_wake <= (bank_sleep & ~sleep_seen) != '0;
    if (!unit_clk_en) gated_cycles <= gated_cycles + 1;
  end

  dfh_buf u_dut (
      .i_clk          (dut_clk),
      .i_rst_n        (rst_n),
      .o_init_done    (init_done),
      .o_cell_valid   (cell_valid),
      .o_cell         (offer_cell),
      .i_cell_take    (cell_take),
      .i_hold_valid   (hold_valid),
      .i_hold         (hold),
      .i_port_valid   (port_valid),
      .o_port_ready   (port_ready),
      .i_port_tag     (port_tag),
      .i_port_data    (port_data),
      .i_port_last    (port_last),
      .i_written_cell (written_cell),
      .o_written      (written),
      .i_deq_valid    (deq_valid),
      .o_deq_ready    (deq_ready),
      .i_deq_cell     (deq_cell),
      .i_deq_discard  (deq_discard),
      .o_rel_valid    (rel_valid),
      .i_rel_ready    (rel_ready),
      .o_rel_cell     (rel_cell),
      .o_rel_header   (rel_header),
      .o_rel_data     (rel_data),
      .o_rel_last     (rel_last),
      .o_free_valid   (free_valid),
      .o_free         (free),
      .i_bank_sleep   (bank_sleep),
      .o_bank_cells   (bank_cells),
      .o_bank_wake_req(bank_wake_req),
      .o_busy         (unit_busy)
  );

  initial clk = 1'b0;
  always #2 clk = !clk;

  // model state, built from the stimulus only
  packet_c by_cell[int];
  int dequeued[int];
  packet_c decided[$];
  packet_c port_queue[NUM_PORTS][$];
  int port_row[NUM_PORTS];
  logic [TAG_W-1:0] port_next_tag[NUM_PORTS];
  packet_c unconfirmed[$];
  packet_c ready_list[$];
  packet_c release_queue[$];
  packet_c free_queue[$];
  packet_c deq_current;
  int rel_row;
  int reserved;
  int next_id;
  longint cycle;
  longint wake_cycle[NUM_BANKS];
  int sleep_cycles[NUM_BANKS];
  bit traffic_on;
  logic [NUM_PORTS-1:0] port_fired;
  bit deq_fired;

  // knobs
  int seed;
  int len_mode;
  int decide_permille;
  int gap_permille;
  int rel_ready_permille;
  int deq_permille;
  int discard_permille;
  bit deq_in_order;
  bit decide_enable;
  bit deq_enable;
  bit pmu_enable;
  bit pmu_eager;

  // counts
  longint beats;
  longint rel_rows;
  int released;
  int discarded;
  int packets;
  int resets;
  int sleeps;
  int wakes;
  int free_banks;
  int short_cycles;

  function automatic int pick_len();
    int roll;
    case (len_mode)
      LEN_MIN: return 1 + $urandom_range(31);
      LEN_BIG: return 4000 + $urandom_range(5000);
      default: begin
        roll = $urandom_range(99);
        if (roll < 60) return 1 + $urandom_range(255);
        if (roll < 85) return 257 + $urandom_range(1743);
        if (roll < 95) return 2001 + $urandom_range(6999);
        return ($urandom_range(1) == 0) ? 1 : MAX_PAYLOAD_BYTES;
      end
    endcase
  endfunction

  function automatic int cells_of(int len);
    return (ITEM_HEADER_BYTES + len + CELL_BYTES - 1) / CELL_BYTES;
  endfunction

  function automatic int out_rows_of(int len);
    return (len + ROW_BYTES - 1) / ROW_BYTES;
  endfunction

  function automatic item_header_t random_header(int port, int len);
    item_header_t header;
    header.channel = CHANNEL_W'($urandom_range(NUM_CHANNELS - 1));
    header.line = line_e'($urandom_range(3));
    header.port = PORT_W'(port);
    header.flags = 8'($urandom);
    header.seq = {$urandom, $urandom};
    header.head_skip = COUNT_W'($urandom);
    header.count = COUNT_W'($urandom);
    header.timestamp = {$urandom, $urandom};
    header.payload_len = LEN_W'(len);
    header.framing = framing_t'($urandom);
    return header;
  endfunction

  function automatic bit port_open(int port);
    return port_queue[port].size() < PORT_OUTSTANDING;
  endfunction

  function automatic bit rows_waiting();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_queue[port].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic clear_model();
    by_cell.delete();
    dequeued.delete();
    decided.delete();
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_queue[port].delete();
      port_row[port] = 0;
      port_next_tag[port] = '0;
    end
    unconfirmed.delete();
    ready_list.delete();
    release_queue.delete();
    free_queue.delete();
    deq_current = null;
    rel_row = 0;
    reserved = 0;
  endtask

  task automatic idle_inputs();
    cell_take = 1'b0;
    hold_valid = 1'b0;
    hold = '0;
    port_valid = '0;
    port_tag = '0;
    port_data = '0;
    port_last = '0;
    written_cell = '0;
    deq_valid = 1'b0;
    deq_cell = '0;
    deq_discard = 1'b0;
    rel_ready = 1'b0;
    port_fired = '0;
    deq_fired = 1'b0;
  endtask

  // row j of a packet as its port presents it, with junk past the payload
  function automatic logic [ROW_W-1:0] port_row_data(packet_c packet, int row);
    logic [ROW_W-1:0] data;
    for (int index = 0; index < ROW_BYTES; index++) begin
      int position = row * ROW_BYTES + index;
      data[index*8+:8] = (position < packet.len) ? packet.payload[position] : 8'($urandom);
    end
    return data;
  endfunction

  // inputs for the cycle, set after the falling edge
  task automatic drive();
    int port;
    packet_c packet;

    // a decision takes the offer, and its entry follows DECISION_DELAY cycles later
    cell_take = 1'b0;
    if (decide_enable && cell_valid && ($urandom_range(999) < decide_permille)) begin
      int len = pick_len();
      port = $urandom_range(NUM_PORTS - 1);
      if (len_mode == LEN_MIN) port = int'(cycle % NUM_PORTS);
      if (port_open(port) && (reserved + cells_of(len) <= NUM_CELLS - CELL_MARGIN)) begin
        if (by_cell.exists(int'(offer_cell))) begin
          $fatal(1, "cell %0d offered while packet %0d holds it", offer_cell,
                 by_cell[int'(offer_cell)].id);
        end
        if (sleep_cycles[offer_cell[CELL_W-1-:BANK_W]] > 2) begin
          $fatal(1, "cell %0d taken from a bank asleep for %0d cycles", offer_cell,
                 sleep_cycles[offer_cell[CELL_W-1-:BANK_W]]);
        end
        packet = new();
        packet.id = next_id++;
        packet.port = port;
        packet.tag = port_next_tag[port]++;
        packet.first_cell = int'(offer_cell);
        packet.len = len;
        packet.cells = cells_of(len);
        packet.header = random_header(port, len);
        packet.payload = new[len];
        foreach (packet.payload[index]) packet.payload[index] = 8'($urandom);
        packet.eligible_cycle = cycle + DECISION_DELAY + HOLD_LEAD;
        packet.done = 1'b0;
        by_cell[packet.first_cell] = packet;
        reserved += packet.cells;
        decided.push_back(packet);
        port_queue[port].push_back(packet);
        cell_take = 1'b1;
        packets++;
      end
    end

    hold_valid = 1'b0;
    if ((decided.size() != 0) && (decided[0].eligible_cycle - HOLD_LEAD <= cycle)) begin
      packet = decided.pop_front();
      hold_valid = 1'b1;
      hold.port = PORT_W'(packet.port);
      hold.tag = packet.tag;
      hold.first_cell = CELL_W'(packet.first_cell);
      hold.cells = PACKET_CELLS_W'(packet.cells);
      hold.header = packet.header;
    end

    // port rows hold still until taken
    for (port = 0; port < NUM_PORTS; port++) begin
      if (!port_valid[port] && (port_queue[port].size() != 0)) begin
        packet = port_queue[port][0];
        if ((packet.eligible_cycle <= cycle) && ($urandom_range(999) >= gap_permille)) begin
          port_valid[port] = 1'b1;
          port_tag[port]   = packet.tag;
          port_data[port]  = port_row_data(packet, port_row[port]);
          port_last[port]  = (port_row[port] == out_rows_of(packet.len) - 1);
        end
      end
    end

    // the oldest finished packet is asked for, or now and then a random cell that must read clear
    if ((unconfirmed.size() != 0) && ((cycle % 2 == 0) || deq_in_order || (unconfirmed.size() > 8)))
    begin
      written_cell = CELL_W'(unconfirmed[0].first_cell);
    end else begin
      written_cell = CELL_W'($urandom_range(NUM_CELLS - 1));
    end

    if (!deq_valid && deq_enable && (ready_list.size() != 0) && ($urandom_range(
            999
        ) < deq_permille)) begin
      int index = deq_in_order ? 0 : $urandom_range(ready_list.size() - 1);
      deq_current = ready_list[index];
      ready_list.delete(index);
      deq_current.discard = ($urandom_range(999) < discard_permille);
      deq_valid = 1'b1;
      deq_cell = CELL_W'(deq_current.first_cell);
      deq_discard = deq_current.discard;
    end

    rel_ready = ($urandom_range(999) < rel_ready_permille);
  endtask

  task automatic check_release();
    packet_c packet;
    int row_bytes;
    if (release_queue.size() == 0) $fatal(1, "release row with no release outstanding");
    packet = release_queue[0];
    if (int'(rel_cell) != packet.first_cell) begin
      $fatal(1, "release row of cell %0d, expected packet %0d at cell %0d", rel_cell, packet.id,
             packet.first_cell);
    end
    if (rel_header !== packet.header) begin
      $fatal(1, "packet %0d row %0d: header %h, expected %h", packet.id, rel_row, rel_header,
             packet.header);
    end
    row_bytes = packet.len - rel_row * ROW_BYTES;
    if (row_bytes > ROW_BYTES) row_bytes = ROW_BYTES;
    for (int index = 0; index < row_bytes; index++) begin
      if (rel_data[index*8+:8] !== packet.payload[rel_row*ROW_BYTES+index]) begin
        $fatal(1, "packet %0d (len %0d) row %0d byte %0d: %h, expected %h", packet.id, packet.len,
               rel_row, index, rel_data[index*8+:8], packet.payload[rel_row*ROW_BYTES+index]);
      end
    end
    if (rel_last !== (rel_row == out_rows_of(packet.len) - 1)) begin
      $fatal(1, "packet %0d row %0d: last %b", packet.id, rel_row, rel_last);
    end
    rel_rows++;
    if (rel_last) begin
      void'(release_queue.pop_front());
      rel_row = 0;
      released++;
    end else begin
      rel_row++;
    end
  endtask

  task automatic check_free();
    packet_c packet;
    if (free_queue.size() == 0) $fatal(1, "free report with no request outstanding");
    packet = free_queue.pop_front();
    if ((int'(free.channel) != int'(packet.header.channel)) || (int'(free.cells) != packet.cells))
    begin
      $fatal(1, "packet %0d: free report channel %0d cells %0d, expected %0d and %0d", packet.id,
             free.channel, free.cells, packet.header.channel, packet.cells);
    end
    dequeued[packet.first_cell]--;
    if (dequeued[packet.first_cell] == 0) dequeued.delete(packet.first_cell);
    reserved -= packet.cells;
    if (packet.discard) discarded++;
  endtask

  // handshakes of the cycle, sampled before the rising edge
  task automatic sample ();
    packet_c packet;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_valid[port] && port_ready[port]) begin
        packet = port_queue[port][0];
        beats++;
        if (port_last[port]) begin
          void'(port_queue[port].pop_front());
          port_row[port] = 0;
          packet.done = 1'b1;
          packet.done_cycle = cycle;
          unconfirmed.push_back(packet);
        end else begin
          port_row[port]++;
        end
      end
    end

    // written must never be seen before the last row, and must follow it within a bound
    if ((unconfirmed.size() != 0) && (int'(written_cell) == unconfirmed[0].first_cell)) begin
      if (written) begin
        ready_list.push_back(unconfirmed.pop_front());
      end else if (cycle - unconfirmed[0].done_cycle > WRITTEN_LIMIT) begin
        $fatal(1, "packet %0d not written %0d cycles after its last row", unconfirmed[0].id,
               WRITTEN_LIMIT);
      end
    end else if (written && !(dequeued.exists(
            int'(written_cell)
        ) && !by_cell.exists(
            int'(written_cell)
        ))) begin
      if (!by_cell.exists(int'(written_cell))) begin
        $fatal(1, "free cell %0d reads written", written_cell);
      end
      if (!by_cell[int'(written_cell)].done) begin
        $fatal(1, "packet %0d reads written before its last row", by_cell[int'(written_cell)].id);
      end
    end

    port_fired = port_valid & port_ready;
    deq_fired  = deq_valid && deq_ready;
    if (deq_fired) begin
      by_cell.delete(deq_current.first_cell);
      if (dequeued.exists(deq_current.first_cell)) dequeued[deq_current.first_cell]++;
      else dequeued[deq_current.first_cell] = 1;
      free_queue.push_back(deq_current);
      if (!deq_current.discard) release_queue.push_back(deq_current);
    end

    if (rel_valid && rel_ready) check_release();
    if (free_valid) check_free();
  endtask

  // power manager: wake on request or on any cell, and sleep an empty bank now and then
  // (at once when eager)
  task automatic pmu();
    int awake_free;
    bit roll;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      awake_free = 0;
      for (int other = 0; other < NUM_BANKS; other++) begin
        if (!bank_sleep[other] && (other != bank)) begin
          awake_free += BANK_CELLS - int'(bank_cells[other]);
        end
      end
      roll = ($urandom_range(99) == 0);
      sleep_cycles[bank] = bank_sleep[bank] ? sleep_cycles[bank] + 1 : 0;
      if (bank_sleep[bank] && (bank_cells[bank] != '0) && (sleep_cycles[bank] > 2)) begin
        $fatal(1, "bank %0d took a cell after %0d cycles asleep", bank, sleep_cycles[bank]);
      end
      if (bank_sleep[bank]) begin
        if (bank_wake_req[bank] || (bank_cells[bank] != '0) || !pmu_enable) begin
          bank_sleep[bank] = 1'b0;
          wake_cycle[bank] = cycle;
          wakes++;
        end
      end else if (pmu_eager ? ((bank_cells[bank] == '0) && (awake_free >= WAKE_FREE_CELLS)
                                && (cycle - wake_cycle[bank] > EAGER_HOLD))
                   : (pmu_enable && roll && (bank_cells[bank] == '0) && (awake_free >= BANK_CELLS)
                      && (cycle - wake_cycle[bank] > CALM_HOLD))) begin
        bank_sleep[bank] = 1'b1;
        sleeps++;
      end
    end

    // two awake banks with free cells
    free_banks = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!bank_sleep[bank] && (int'(bank_cells[bank]) < BANK_CELLS)) free_banks++;
    end
    if ((bank_sleep != '0) && (free_banks < MIN_AWAKE_BANKS)) short_cycles++;
    else short_cycles = 0;
    if (short_cycles > SHORT_LIMIT) begin
      $fatal(1, "%0d awake banks with free cells for %0d cycles while a bank sleeps", free_banks,
             short_cycles);
    end
  endtask

  // one process drives and samples every cycle, so the tasks above are elaborated once
  always begin
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", cycle);
    if (traffic_on) begin
      port_valid = port_valid & ~port_fired;
      if (deq_fired) deq_valid = 1'b0;
      port_fired = '0;
      deq_fired  = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (port_valid[port] && port_queue[port].size() == 0) port_valid[port] = 1'b0;
      end
      pmu();
      drive();
      #1;
      sample ();
    end
  end

  // corner cases reached, read from inside the design for coverage only
  int cover_header_wait;
  int cover_two_rows;
  int cover_tail_new_cell;
  int cover_discard_chain;
  int cover_skid_full;
  int cover_wake;

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_dut.u_enq.header_valid_r && (u_dut.u_enq.skid_count_r != 0) && !u_dut.u_enq.skid_pop)
        cover_header_wait++;
      if (u_dut.u_deq.push_joined && u_dut.u_deq.push_tail) cover_two_rows++;
      if (u_dut.u_enq.tail_write && u_dut.u_enq.row_needs_cell) cover_tail_new_cell++;
      if (u_dut.u_deq.discard && u_dut.u_deq.more_cells) cover_discard_chain++;
      if (!u_dut.u_enq.skid_room) cover_skid_full++;
      if (bank_wake_req != '0) cover_wake++;
    end
  end

  task automatic run(int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // everything decided has been freed
  task automatic drain(int limit);
    longint start = cycle;
    decide_enable = 1'b0;
    deq_enable = 1'b1;
    while ((by_cell.size() != 0) || (free_queue.size() != 0) || (release_queue.size() != 0)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        $fatal(1, "drain: %0d packets left after %0d cycles (%0d ready, %0d unconfirmed)",
               by_cell.size(), limit, ready_list.size(), unconfirmed.size());
      end
    end
    run(8);
  endtask

  task automatic check_empty();
    int sum = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) sum += int'(bank_cells[bank]);
    // the offer and the enqueue spare stay outside the free lists
    if (sum > 2) $fatal(1, "%0d cells still in use after the drain", sum);
    check_quiet();
  endtask

  // an empty buffer must report idle once its free lists are topped up, so its clock can stop
  task automatic check_quiet();
    longint gated_before;
    int waited = 0;
    while (unit_busy) begin
      waited++;
      if (waited > QUIET_LIMIT)
        $fatal(1, "cycle %0d: still busy %0d cycles after the drain", cycle, waited);
      @(posedge clk);
    end
    gated_before = gated_cycles;
    run(QUIET_CYCLES);
    if (gating && (gated_cycles - gated_before < QUIET_CYCLES / 2)) begin
      $fatal(1, "cycle %0d: clock gated in %0d of %0d idle cycles", cycle,
             gated_cycles - gated_before, QUIET_CYCLES);
    end
  endtask

  // reset, then an access in the first cycle after it
  task automatic reset_block(int length);
    longint start;
    @(posedge clk);
    traffic_on = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    idle_inputs();
    clear_model();
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    resets++;

    // rows and a dequeue are offered in the first cycle after reset, and none may be accepted
    port_valid = '1;
    port_last  = '1;
    deq_valid  = 1'b1;
    deq_cell   = CELL_W'($urandom_range(NUM_CELLS - 1));
    #1;
    if (port_ready != '0) $fatal(1, "port ready in the first cycle after reset");
    if (deq_ready) $fatal(1, "dequeue ready in the first cycle after reset");
    if (cell_valid) $fatal(1, "offer valid in the first cycle after reset");
    @(negedge clk);
    idle_inputs();

    start = cycle;
    while (!init_done) begin
      @(negedge clk);
      #1;
      if (!init_done && (port_ready != '0 || deq_ready || cell_valid)) begin
        $fatal(1, "handshake before init done");
      end
      if (cycle - start > INIT_LIMIT) $fatal(1, "init not done after %0d cycles", INIT_LIMIT);
    end
    @(posedge clk);
    traffic_on = 1'b1;
  endtask

  task automatic set_mixed();
    len_mode = LEN_MIXED;
    decide_permille = 300;
    gap_permille = 200;
    rel_ready_permille = 700;
    deq_permille = 600;
    discard_permille = 200;
    deq_in_order = 1'b0;
    decide_enable = 1'b1;
    deq_enable = 1'b1;
  endtask

  // eight ports of one-row packets, one entry, one beat in and one row out per cycle
  task automatic rate_test(bit eager);
    longint beats_start;
    longint rows_start;
    longint awake_sum;
    int beat_permille;
    int row_permille;
    len_mode = LEN_MIN;
    decide_permille = 1000;
    gap_permille = 0;
    rel_ready_permille = 1000;
    deq_permille = 1000;
    discard_permille = 0;
    deq_in_order = 1'b1;
    decide_enable = 1'b1;
    deq_enable = 1'b0;
    pmu_enable = eager;
    pmu_eager = eager;
    run(600);
    deq_enable = 1'b1;
    run(200);
    beats_start = beats;
    rows_start  = rel_rows;
    awake_sum   = 0;
    repeat (RATE_WINDOW) begin
      @(posedge clk);
      awake_sum += NUM_BANKS - $countones(bank_sleep);
    end
    beat_permille = int'((beats - beats_start) * 1000 / RATE_WINDOW);
    row_permille  = int'((rel_rows - rows_start) * 1000 / RATE_WINDOW);
    $display(
        "rate: %0d beats in and %0d rows out per 1000 cycles over %0d cycles, %0d.%0d banks awake",
        beat_permille, row_permille, RATE_WINDOW, awake_sum / RATE_WINDOW,
        (awake_sum * 10 / RATE_WINDOW) % 10);
    if (beat_permille < RATE_MIN_PERMILLE || row_permille < RATE_MIN_PERMILLE) begin
      $fatal(1, "sustained rate below %0d per 1000 cycles", RATE_MIN_PERMILLE);
    end
    drain(20000);
    check_empty();
    pmu_eager = 1'b0;
  endtask

  // large packets until the upstream margin stops decisions, then everything out
  task automatic fill_test();
    int peak = 0;
    int sum;
    set_mixed();
    len_mode = LEN_BIG;
    decide_permille = 1000;
    deq_enable = 1'b0;
    pmu_enable = 1'b1;
    while (reserved + cells_of(MAX_PAYLOAD_BYTES) <= NUM_CELLS - CELL_MARGIN) @(posedge clk);
    len_mode = LEN_MIN;
    run(2000);
    decide_enable = 1'b0;
    while ((decided.size() != 0) || (unconfirmed.size() != 0) || rows_waiting()) begin
      @(posedge clk);
      sum = 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) sum += int'(bank_cells[bank]);
      if (sum > peak) peak = sum;
    end
    $display("fill: %0d cells reserved, %0d in use at the peak", reserved, peak);
    if (peak < NUM_CELLS - 2 * CELL_MARGIN) $fatal(1, "fill reached only %0d cells", peak);
    drain(200000);
    check_empty();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("gating=%d", gating)) gating = 1'b1;
    void'($urandom(seed));
    $display("seed %0d", seed);
    idle_open = 1'b1;
    gated_cycles = 0;
    cycle = 0;
    traffic_on = 1'b0;
    next_id = 0;
    beats = 0;
    rel_rows = 0;
    bank_sleep = '0;
    pmu_eager = 1'b0;
    rst_n = 1'b0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wake_cycle[bank]   = 0;
      sleep_cycles[bank] = 0;
    end
    idle_inputs();
    clear_model();
    set_mixed();
    pmu_enable = 1'b0;
    repeat (3) @(negedge clk);
    reset_block(2);

    // random traffic with backpressure, gaps, discards and bank sleep
    set_mixed();
    pmu_enable = 1'b1;
    run(30000);
    drain(200000);
    check_empty();

    // reset in mid-traffic
    set_mixed();
    run(3000 + $urandom_range(3000));
    reset_block(1 + $urandom_range(4));
    set_mixed();
    run(20000);
    drain(200000);
    check_empty();

    // sparse traffic, so that most requests meet a stopped clock
    set_mixed();
    decide_permille = 4;
    run(30000);
    drain(200000);
    check_empty();

    rate_test(1'b0);
    rate_test(1'b1);
    fill_test();

    // more mixed traffic after the fill, in order and out of order
    set_mixed();
    pmu_enable = 1'b1;
    rel_ready_permille = 300;
    run(20000);
    drain(200000);
    check_empty();

    $display("packets %0d released %0d discarded %0d beats %0d rows %0d resets %0d sleeps %0d",
             packets, released, discarded, beats, rel_rows, resets, sleeps);
    $display("covered: header waits %0d, two release rows %0d, tail row in new cell %0d",
             cover_header_wait, cover_two_rows, cover_tail_new_cell);
    $display("covered: discard chain steps %0d, skid full %0d, wake requests %0d, wakes %0d",
             cover_discard_chain, cover_skid_full, cover_wake, wakes);
    $display("unit clock gated in %0d cycles", gated_cycles);
    if (cover_header_wait == 0 || cover_two_rows == 0 || cover_tail_new_cell == 0
        || cover_discard_chain == 0 || cover_wake == 0) begin
      $fatal(1, "a corner case was not reached");
    end
    if (gating && (gated_cycles == 0)) $fatal(1, "clock gating was never exercised");
    $display("PASS");
    $finish;
  end

endmodule
