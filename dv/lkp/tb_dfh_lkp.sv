`timescale 1ns / 1ps

module tb_dfh_lkp;

  import dfh_pkg::*;
  import dfh_lkp_pkg::lkp_entry_t;
  import dfh_lkp_pkg::LKP_ENTRY_W;
  import dfh_lkp_pkg::LKP_WAYS;
  import dfh_lkp_pkg::LKP_SLOTS;

  localparam int RESULT_LATENCY = 4;
  localparam int FREE_PERIOD = 8;
  localparam int CHANNEL_KEYS = 3 * NUM_CHANNELS;
  localparam int TABLE_SLOTS = 2048;
  localparam int WATCHDOG_CYCLES = 4_000_000;
  localparam int COMMAND_TIMEOUT = 50_000;

  logic clk;
  logic rst_n;
  logic init_done;
  logic [NUM_PORTS-1:0] sum_valid;
  logic [NUM_PORTS-1:0] sum_ready;
  pkt_summary_t [NUM_PORTS-1:0] sum;
  logic stall;
  logic res_valid;
  lkp_result_t res;
  logic cmd_valid;
  logic cmd_ready;
  lkp_cmd_t cmd;
  logic reply_valid;
  lkp_reply_t reply;
  logic [11:0] entries;

  dfh_lkp dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_init_done  (init_done),
      .i_sum_valid  (sum_valid),
      .o_sum_ready  (sum_ready),
      .i_sum        (sum),
      .i_stall      (stall),
      .o_res_valid  (res_valid),
      .o_res        (res),
      .i_cmd_valid  (cmd_valid),
      .o_cmd_ready  (cmd_ready),
      .i_cmd        (cmd),
      .o_reply_valid(reply_valid),
      .o_reply      (reply),
      .o_entries    (entries)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // reference set
  lkp_value_t model[lkp_key_t];
  lkp_key_t model_keys[$];
  lkp_key_t port_keys[NUM_PORTS][$];

  function automatic void model_add(lkp_key_t key, lkp_value_t value);
    model[key] = value;
    model_keys.push_back(key);
    port_keys[key.port].push_back(key);
  endfunction

  function automatic void model_remove(lkp_key_t key);
    model.delete(key);
    for (int index = 0; index < model_keys.size(); index++) begin
      if (model_keys[index] == key) begin
        model_keys.delete(index);
        break;
      end
    end
    for (int index = 0; index < port_keys[key.port].size(); index++) begin
      if (port_keys[key.port][index] == key) begin
        port_keys[key.port].delete(index);
        break;
      end
    end
  endfunction

  function automatic void model_clear();
    model.delete();
    model_keys.delete();
    for (int port = 0; port < NUM_PORTS; port++) port_keys[port].delete();
  endfunction

  // stimulus helpers
  function automatic lkp_key_t random_key();
    lkp_key_t key;
    key.src_ip = $urandom;
    key.dst_ip = $urandom;
    key.dst_port = 16'($urandom);
    key.port = PORT_W'($urandom);
    return key;
  endfunction

  function automatic lkp_value_t random_value();
    lkp_value_t value;
    value.channel = CHANNEL_W'($urandom);
    value.line = line_e'($urandom_range(3));
    return value;
  endfunction

  // cycle count and commands seen, shared by the monitors
  longint cycle;
  int watchdog_cycles;
  initial watchdog_cycles = 0;

  typedef struct {
    lkp_key_t key;
    longint   start;
    longint   finish;
  } command_span_t;
  command_span_t spans[$];
  logic command_active;
  lkp_cmd_t active_cmd;
  longint active_start;
  logic active_present;
  lkp_value_t active_value;
  int active_size;

  // a key is unstable for a lookup when a command on it overlaps the lookup
  function automatic logic key_touched(lkp_key_t key, longint start, longint finish);
    if (command_active && (active_cmd.key == key)) return 1'b1;
    foreach (spans[index]) begin
      if ((spans[index].key == key) && (spans[index].finish >= start) &&
          (spans[index].start <= finish)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // port sources
  int key_mix_present;
  int key_mix_active;
  int idle_percent;
  logic ports_busy;

  logic sweep_active;
  int sweep_index[NUM_PORTS];

  // Keys in the buckets that the engine reads are the ones a move can displace, so lookups
  // favour them. The rows are taken from the design for stimulus only.
  lkp_key_t hot_keys[NUM_PORTS][$];
  int key_mix_hot;
  logic [LKP_WAYS-1:0] engine_read_r;

  always @(posedge clk) begin
    engine_read_r <= dut.engine_rd_en;
    if (!rst_n || (cmd_valid && cmd_ready)) begin
      for (int port = 0; port < NUM_PORTS; port++) hot_keys[port].delete();
    end else begin
      for (int way = 0; way < LKP_WAYS; way++) begin
        if (engine_read_r[way]) begin
          for (int slot = 0; slot < LKP_SLOTS; slot++) begin
            lkp_entry_t entry;
            entry = dut.rd_row[way][slot*LKP_ENTRY_W+:LKP_ENTRY_W];
            if (entry.valid && (hot_keys[entry.key.port].size() < 64)) begin
              hot_keys[entry.key.port].push_back(entry.key);
            end
          end
        end
      end
    end
  end

  function automatic pkt_summary_t make_summary(int port);
    pkt_summary_t summary;
    lkp_key_t key;
    int pick;
    int source_port;
    pick = $urandom_range(99);
    // now and then a key of the next port, which must not match here
    source_port = ($urandom_range(9) == 0) ? (port + 1) % NUM_PORTS : port;
    if (sweep_active && (sweep_index[port] < port_keys[port].size())) begin
      key = port_keys[port][sweep_index[port]];
      sweep_index[port]++;
    end else if ((pick < key_mix_hot) && (hot_keys[port].size() > 0)) begin
      // the latest rows read are most often the ones being moved
      if ($urandom_range(9) < 6) begin
        key = hot_keys[port][hot_keys[port].size()-1-$urandom_range(hot_keys[port].size()>1)];
      end else begin
        key = hot_keys[port][$urandom_range(hot_keys[port].size()-1)];
      end
    end else if ((pick < key_mix_present) && (port_keys[source_port].size() > 0)) begin
      key = port_keys[source_port][$urandom_range(port_keys[source_port].size()-1)];
    end else if ((pick < key_mix_present + key_mix_active) && command_active) begin
      key = active_cmd.key;
    end else begin
      key = random_key();
    end
    summary.src_ip = key.src_ip;
    summary.dst_ip = key.dst_ip;
    summary.dst_port = key.dst_port;
    summary.payload_len = LEN_W'($urandom);
    summary.timestamp = {$urandom, $urandom};
    summary.tag = TAG_W'($urandom);
    for (int word = 0; word < WINDOW_W / 32; word++) begin
      summary.window[32*word+:32] = $urandom;
    end
    return summary;
  endfunction

  // keys are presented on the port they name, so most lookups can hit
  logic [PORT_W-1:0] last_grant;
  logic last_grant_known;

  always @(posedge clk) begin
    if (!rst_n && !ports_busy) begin
      sum_valid <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (!sum_valid[port] || sum_ready[port]) begin
          if (ports_busy || ($urandom_range(99) >= idle_percent)) begin
            sum[port] <= make_summary(port);
            sum_valid[port] <= 1'b1;
          end else begin
            sum_valid[port] <= 1'b0;
          end
        end
      end
    end
  end

  // reset has been low for at least one edge
  logic in_reset;
  always @(posedge clk) in_reset <= !rst_n;

  // grant and result monitor
  typedef struct {
    int           port;
    pkt_summary_t summary;
    lkp_key_t     key;
    longint       cycle;
    logic         ready;
    logic         present;
    lkp_value_t   value;
  } grant_t;
  grant_t grants[$];
  logic [FREE_PERIOD-1:0] grant_history;
  logic [FREE_PERIOD-1:0] busy_history;
  longint lookups_checked;
  longint hits_checked;
  longint misses_checked;

  always @(posedge clk) begin
    if (!rst_n) begin
      if ((sum_ready != '0) && in_reset) $fatal(1, "grant during reset");
      grants.delete();
      grant_history <= '0;
      busy_history  <= '0;
      last_grant_known = 1'b0;
    end else begin
      logic granted;
      granted = 1'b0;
      if ((sum_ready & ~sum_valid) != '0) $fatal(1, "ready without valid");
      if (!$onehot0(sum_ready)) $fatal(1, "more than one grant");
      if (stall && (sum_ready != '0)) $fatal(1, "grant during stall");
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (sum_valid[port] && sum_ready[port]) begin
          grant_t entry;
          granted = 1'b1;
          if (last_grant_known) begin
            for (int offset = 1; offset <= NUM_PORTS; offset++) begin
              int candidate;
              candidate = (int'(last_grant) + offset) % NUM_PORTS;
              if (sum_valid[candidate]) begin
                if (candidate != port) $fatal(1, "round robin order broken");
                break;
              end
            end
          end
          last_grant = PORT_W'(port);
          last_grant_known = 1'b1;
          entry.port = port;
          entry.summary = sum[port];
          entry.key = '{
              src_ip: sum[port].src_ip,
              dst_ip: sum[port].dst_ip,
              dst_port: sum[port].dst_port,
              port: PORT_W'(port)
          };
          entry.cycle = cycle;
          entry.ready = init_done;
          entry.present = model.exists(entry.key);
          entry.value = entry.present ? model[entry.key] : '0;
          grants.push_back(entry);
        end
      end

      // at most seven grants in any eight cycles, exactly seven when every port waits
      begin
        logic [FREE_PERIOD-1:0] window_grants;
        logic [FREE_PERIOD-1:0] window_busy;
        window_grants = {grant_history[FREE_PERIOD-2:0], granted};
        window_busy   = {busy_history[FREE_PERIOD-2:0], (&sum_valid) && !stall && !in_reset};
        if ($countones(window_grants) > FREE_PERIOD - 1) $fatal(1, "eight grants in eight cycles");
        if ((&window_busy) && ($countones(window_grants) != FREE_PERIOD - 1)) begin
          $fatal(1, "busy ports got %0d grants in eight cycles", $countones(window_grants));
        end
        grant_history <= window_grants;
        busy_history  <= window_busy;
      end

      if (res_valid) begin
        grant_t expected;
        if (grants.size() == 0) $fatal(1, "result without a lookup");
        expected = grants.pop_front();
        if (cycle != expected.cycle + RESULT_LATENCY) begin
          $fatal(1, "result latency %0d", cycle - expected.cycle);
        end
        if ((int'(res.port) != expected.port) || (res.summary != expected.summary)) begin
          $fatal(1, "result out of order or corrupted");
        end
        if (!expected.ready) begin
          if (res.hit) $fatal(1, "hit before initialization");
        end else if (!key_touched(expected.key, expected.cycle, cycle)) begin
          lookups_checked++;
          if (expected.present) begin
            hits_checked++;
            if (!res.hit) $fatal(1, "present key missed at cycle %0d", cycle);
            if (res.value != expected.value) $fatal(1, "wrong value for a present key");
          end else begin
            misses_checked++;
            if (res.hit) $fatal(1, "absent key hit at cycle %0d", cycle);
          end
        end
      end
      if ((grants.size() > 0) && (grants[0].cycle + RESULT_LATENCY < cycle)) begin
        $fatal(1, "lookup result missing");
      end
    end
  end

  // command monitor
  longint moves_seen;
  longint stash_inserts;
  int engine_writes;
  int full_replies;
  longint longest_command;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
    if (!rst_n) begin
      command_active = 1'b0;
      spans.delete();
      model_clear();
    end else begin
      if (dut.engine_wr_en != '0) engine_writes++;
      if (cmd_valid && cmd_ready) begin
        if (command_active) $fatal(1, "second command accepted");
        command_active = 1'b1;
        active_cmd = cmd;
        active_start = cycle;
        active_present = model.exists(cmd.key);
        active_value = active_present ? model[cmd.key] : '0;
        active_size = model.size();
        engine_writes = 0;
      end
      if (!init_done && cmd_ready) $fatal(1, "command ready before initialization");
      if (reply_valid) begin
        if (!command_active) $fatal(1, "reply without a command");
        command_active = 1'b0;
        if (cycle - active_start > longest_command) longest_command = cycle - active_start;
        unique case (active_cmd.op)
          LKP_OP_SEARCH: begin
            if (active_present) begin
              if ((reply.status != LKP_STATUS_OK) || (reply.value != active_value)) begin
                $fatal(1, "search of a present key");
              end
            end else if (reply.status != LKP_STATUS_NOT_FOUND) begin
              $fatal(1, "search of an absent key");
            end
          end
          LKP_OP_DELETE: begin
            if (active_present) begin
              if (reply.status != LKP_STATUS_OK) $fatal(1, "delete of a present key");
              model_remove(active_cmd.key);
            end else if (reply.status != LKP_STATUS_NOT_FOUND) begin
              $fatal(1, "delete of an absent key");
            end
          end
          LKP_OP_INSERT: begin
            if (active_present) begin
              if (reply.status != LKP_STATUS_EXISTS) $fatal(1, "insert of a present key");
            end else if (reply.status == LKP_STATUS_OK) begin
              model_add(active_cmd.key, active_cmd.value);
              if (engine_writes > 1) moves_seen++;
              if (engine_writes == 0) stash_inserts++;
            end else if (reply.status == LKP_STATUS_FULL) begin
              full_replies++;
              if (engine_writes != 0) $fatal(1, "full insert wrote the table");
              if (active_size < CHANNEL_KEYS) begin
                $fatal(1, "table full with only %0d keys", active_size);
              end
            end else begin
              $fatal(1, "insert status %0d", reply.status);
            end
          end
          default: ;
        endcase
        if (int'(entries) != model.size()) begin
          $fatal(1, "entries %0d, expected %0d", entries, model.size());
        end
        spans.push_back('{key: active_cmd.key, start: active_start, finish: cycle});
        if (spans.size() > 4) void'(spans.pop_front());
      end
    end
  end

  // command driver
  lkp_reply_t last_reply;

  // inputs change at the falling edge, so a command is never taken twice
  task automatic send_command(lkp_op_e op, lkp_key_t key, lkp_value_t value);
    int waited;
    @(negedge clk);
    cmd = '{op: op, key: key, value: value};
    cmd_valid = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > COMMAND_TIMEOUT) $fatal(1, "command not accepted");
    end while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic wait_reply();
    int waited;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > COMMAND_TIMEOUT) $fatal(1, "no reply");
    end while (!reply_valid);
    last_reply = reply;
  endtask

  // the monitors update the model at the reply edge, so the next step starts half a cycle later
  task automatic run_command(lkp_op_e op, lkp_key_t key, lkp_value_t value);
    send_command(op, key, value);
    wait_reply();
    @(negedge clk);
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

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // stall driver
  int stall_percent;
  always @(posedge clk) begin
    stall <= ($urandom_range(99) < stall_percent);
  end

  // realistic channel keys: A and B groups, and a reply port per channel
  function automatic void channel_keys(int pattern, output lkp_key_t keys[$]);
    logic [31:0] sources[4];
    keys.delete();
    for (int index = 0; index < 4; index++) sources[index] = $urandom;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      lkp_key_t key_a;
      lkp_key_t key_b;
      lkp_key_t key_reply;
      unique case (pattern)
        0: begin
          key_a = '{sources[0], {8'd239, 8'd1, 7'd0, 9'(channel)}, 16'd30001, 3'd0};
          key_b = '{sources[1], {8'd239, 8'd2, 7'd0, 9'(channel)}, 16'd30001, 3'd1};
          key_reply = '{sources[2], 32'h0a00_0001, 16'(40000 + channel), 3'd2};
        end
        1: begin
          key_a = '{
              sources[channel%2],
              {8'd239, 8'(channel / 64), 8'd0, 8'(channel % 64)},
              16'(10000 + channel / 64),
              3'd0
          };
          key_b = '{
              sources[2+channel%2],
              {8'd239, 8'(channel / 64), 8'd1, 8'(channel % 64)},
              16'(10000 + channel / 64),
              3'd4
          };
          key_reply = '{sources[0] ^ 32'd1, 32'hc0a8_0001, 16'(50000 + 2 * channel), 3'd1};
        end
        2: begin
          key_a = '{sources[0], {8'd239, 8'd255, 7'd0, 9'(channel)}, 16'd5000, 3'd0};
          key_b = '{sources[0], {8'd239, 8'd255, 7'd0, 9'(channel)}, 16'd5000, 3'd1};
          key_reply = '{sources[0], 32'h0a00_0001, 16'(5000 + channel), 3'd0};
        end
        default: begin
          key_a = '{sources[0], 32'hef01_0101, 16'(30000 + channel), 3'd0};
          key_b = '{sources[1], 32'hef02_0202, 16'(30000 + channel), 3'd1};
          key_reply = '{sources[2], 32'h0a00_0001, 16'(31000 + channel), 3'd2};
        end
      endcase
      keys.push_back(key_a);
      keys.push_back(key_b);
      keys.push_back(key_reply);
    end
  endfunction

  // every present key through the ports, checked by the monitor
  task automatic sweep_present_keys();
    logic done;
    int   waited;
    for (int port = 0; port < NUM_PORTS; port++) sweep_index[port] = 0;
    sweep_active = 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 100_000) $fatal(1, "sweep did not finish");
      done = 1'b1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (sweep_index[port] < port_keys[port].size()) done = 1'b0;
      end
    end while (!done);
    sweep_active = 1'b0;
    repeat (2 * RESULT_LATENCY) @(posedge clk);
  endtask

  // phases
  int seed;
  longint phase_start;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = '0;
    stall = 1'b0;
    sum_valid = '0;
    sum = '0;
    cycle = 0;
    ports_busy = 1'b0;
    sweep_active = 1'b0;
    idle_percent = 50;
    stall_percent = 0;
    key_mix_present = 40;
    key_mix_active = 20;
    key_mix_hot = 0;
    lookups_checked = 0;
    hits_checked = 0;
    misses_checked = 0;
    moves_seen = 0;
    stash_inserts = 0;
    full_replies = 0;
    longest_command = 0;
    engine_writes = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // commands wait for initialization
    @(posedge clk);
    if (cmd_ready) $fatal(1, "command ready in the first cycle after reset");
    wait_init();

    // basic commands on a small key pool
    begin
      lkp_key_t pool[$];
      for (int index = 0; index < 24; index++) pool.push_back(random_key());
      for (int step = 0; step < 400; step++) begin
        lkp_key_t key;
        int op;
        key = pool[$urandom_range(pool.size()-1)];
        op  = $urandom_range(2);
        run_command(op == 0 ? LKP_OP_INSERT : (op == 1 ? LKP_OP_DELETE : LKP_OP_SEARCH), key,
                    random_value());
      end
      run_command(LKP_OP_SEARCH, random_key(), random_value());
      if (last_reply.status != LKP_STATUS_NOT_FOUND) $fatal(1, "search of a new key");
    end
    $display("basic commands done, %0d keys", model.size());

    // load the table under full lookup traffic with stalls, with moves and deletes
    ports_busy = 1'b1;
    stall_percent = 5;
    key_mix_hot = 50;
    key_mix_present = 70;
    key_mix_active = 10;
    while (model.size() < 1600) begin
      int op;
      op = $urandom_range(9);
      if ((op == 0) && (model_keys.size() > 0)) begin
        run_command(LKP_OP_DELETE, model_keys[$urandom_range(model_keys.size()-1)], '0);
      end else if (op == 1) begin
        run_command(LKP_OP_SEARCH, random_key(), '0);
      end else begin
        run_command(LKP_OP_INSERT, random_key(), random_value());
      end
    end
    for (int step = 0; step < 300; step++) begin
      if ($urandom_range(1) == 0) begin
        run_command(LKP_OP_DELETE, model_keys[$urandom_range(model_keys.size()-1)], '0);
      end else begin
        run_command(LKP_OP_INSERT, random_key(), random_value());
      end
    end
    stall_percent = 0;
    sweep_present_keys();
    $display("traffic phase done, %0d keys, %0d inserts with moves, %0d lookups checked",
             model.size(), moves_seen, lookups_checked);
    if (moves_seen == 0) $fatal(1, "no insert needed a move");

    // reset in mid-traffic and mid-command, then a lookup and a command at once
    send_command(LKP_OP_INSERT, random_key(), random_value());
    repeat ($urandom_range(3, 12)) @(posedge clk);
    apply_reset($urandom_range(1, 3));
    begin
      lkp_key_t key;
      key = random_key();
      send_command(LKP_OP_INSERT, key, random_value());
      if (!init_done) $fatal(1, "command accepted during initialization");
      wait_reply();
      @(negedge clk);
      if (last_reply.status != LKP_STATUS_OK) $fatal(1, "first insert after reset");
      run_command(LKP_OP_DELETE, key, '0);
    end
    if (entries != 0) $fatal(1, "entries after reset");
    key_mix_present = 0;
    repeat (200) @(posedge clk);

    // fill with the channel keys, then random keys to full
    begin
      lkp_key_t keys[$];
      int pattern;
      int full_seen;
      pattern = seed % 4;
      channel_keys(pattern, keys);
      stall_percent = 10;
      key_mix_hot = 40;
      key_mix_present = 70;
      foreach (keys[index]) begin
        run_command(LKP_OP_INSERT, keys[index], '{CHANNEL_W'(index / 3), line_e'(index % 3)});
        if (last_reply.status != LKP_STATUS_OK) begin
          $fatal(1, "channel key %0d of pattern %0d did not insert", index, pattern);
        end
      end
      $display("pattern %0d: %0d channel keys inserted, %0d with moves, %0d in the stash", pattern,
               keys.size(), moves_seen, stash_inserts);
      foreach (keys[index]) begin
        run_command(LKP_OP_SEARCH, keys[index], '0);
      end
      stall_percent = 0;
      sweep_present_keys();

      full_seen = 0;
      while (full_seen < 3) begin
        int size_before;
        lkp_key_t key;
        key = random_key();
        size_before = model.size();
        run_command(LKP_OP_INSERT, key, random_value());
        if (last_reply.status == LKP_STATUS_FULL) begin
          full_seen++;
          run_command(LKP_OP_SEARCH, key, '0);
          if (int'(entries) != size_before) $fatal(1, "full insert changed the count");
        end
        if (model.size() > TABLE_SLOTS + 8) $fatal(1, "table never reports full");
      end
      $display("full at %0d keys, %0d in the stash", model.size(), stash_inserts);
      sweep_present_keys();

      // delete everything back to empty
      while (model_keys.size() > 0) begin
        run_command(LKP_OP_DELETE, model_keys[$urandom_range(model_keys.size()-1)], '0);
      end
      sweep_present_keys();
    end

    if (lookups_checked == 0 || hits_checked == 0 || misses_checked == 0) begin
      $fatal(1, "lookup checks did not run");
    end
    $display("%0d lookups checked (%0d hits, %0d misses), %0d inserts with moves", lookups_checked,
             hits_checked, misses_checked, moves_seen);
    $display("longest command %0d cycles", longest_command);
    $display("PASS tb_dfh_lkp");
    $finish;
  end

endmodule
