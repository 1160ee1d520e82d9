module tb_dfh_pmu;
  import dfh_pkg::*;
  import dfh_pmu_pkg::*;

  localparam int DOMAINS = NUM_PORTS + NUM_UNITS;
  localparam int RANDOM_CYCLES = 60_000;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  longint                                          cycle = 0;

  // stimulus
  logic                                            rst_n;
  logic                                            test_mode;
  pmu_control_t                                    control;
  logic         [    IDLE_W-1:0]                   idle_cycles;
  logic         [ NUM_PORTS-1:0]                   port_wake;
  logic         [ NUM_PORTS-1:0]                   port_busy;
  logic         [ NUM_UNITS-1:0]                   unit_wake;
  logic         [ NUM_UNITS-1:0]                   unit_req;
  logic         [ NUM_UNITS-1:0]                   unit_busy;
  logic         [NUM_GROUPS-1:0]                   group_write;
  logic         [ NUM_BANKS-1:0][BANK_CELLS_W-1:0] bank_cells;
  logic         [ NUM_BANKS-1:0]                   bank_wake_req;

  pmu_status_t                                     status;
  logic         [ NUM_PORTS-1:0]                   port_clk_en;
  logic         [ NUM_PORTS-1:0]                   port_recent;
  logic         [ NUM_UNITS-1:0]                   unit_clk_en;
  logic         [ NUM_UNITS-1:0]                   unit_recent;
  logic         [NUM_GROUPS-1:0]                   group_clk_en;
  logic                                            group_gating;
  logic         [ NUM_BANKS-1:0]                   bank_sleep;

  dfh_pmu u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_test_mode    (test_mode),
      .i_control      (control),
      .i_idle_cycles  (idle_cycles),
      .o_status       (status),
      .i_port_wake    (port_wake),
      .i_port_busy    (port_busy),
      .o_port_clk_en  (port_clk_en),
      .o_port_recent  (port_recent),
      .i_unit_wake    (unit_wake),
      .i_unit_req     (unit_req),
      .i_unit_busy    (unit_busy),
      .o_unit_clk_en  (unit_clk_en),
      .o_unit_recent  (unit_recent),
      .o_group_gating (group_gating),
      .i_group_clk_en (group_clk_en),
      .i_bank_cells   (bank_cells),
      .i_bank_wake_req(bank_wake_req),
      .o_bank_sleep   (bank_sleep)
  );

  // group gates open on their own writes, all of them without permission, and none while both
  // units that hold group flops are stopped
  assign group_clk_en = (group_write | {NUM_GROUPS{!group_gating}}) &
      {NUM_GROUPS{unit_clk_en[UNIT_GAP] || unit_clk_en[UNIT_OUT]}};

  // Reference model. A block's gate is open in a cycle when gating is off, when the block was woken
  // or active in the cycle before, or when its idle count had not reached the threshold (at least
  // 16). The count advances only in cycles in which the gate is open, and stops at the threshold.
  // A bank is awake in the cycle of its own activity as well, and its count sees that activity one
  // cycle later.
  int idle_count[DOMAINS];
  int bank_idle_count[NUM_BANKS];
  logic [DOMAINS-1:0] model_open;
  logic [NUM_BANKS-1:0] model_bank_open;
  logic [NUM_BANKS-1:0] bank_active_seen;
  pmu_status_t model_status;
  bit model_valid = 1'b0;

  // coverage of the interesting events
  int gate_events;
  int wake_events;
  int sleep_events;
  int bank_wake_events;
  int test_mode_cycles;
  int reset_cycles;
  int first_cycle_requests;
  logic [DOMAINS-1:0] enable_seen_r;
  logic [NUM_BANKS-1:0] awake_seen_r;
  logic rst_seen_r;

  function automatic int effective_limit();
    effective_limit = (int'(idle_cycles) < MIN_IDLE_CYCLES) ? MIN_IDLE_CYCLES : int'(idle_cycles);
  endfunction

  function automatic logic [DOMAINS-1:0] activity();
    activity = {unit_req | unit_busy, port_busy};
  endfunction

  function automatic logic [DOMAINS-1:0] wakes();
    wakes = {unit_wake, port_wake};
  endfunction

  // partly used banks and then the lowest empty banks, until two banks with free cells are awake
  function automatic logic [NUM_BANKS-1:0] spare_bank();
    int wanted = 2;
    spare_bank = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_cells[b] != 0 && bank_cells[b] != CELLS_PER_BANK) wanted--;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (bank_cells[b] == 0 && wanted > 0) begin
        spare_bank[b] = 1'b1;
        wanted--;
      end
    end
  endfunction

  function automatic logic [NUM_BANKS-1:0] bank_activity();
    logic [NUM_BANKS-1:0] spare = spare_bank();
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_activity[b] = (bank_cells[b] != 0) || bank_wake_req[b] || spare[b];
    end
  endfunction

  always @(posedge clk) begin
    logic [DOMAINS-1:0] active;
    logic [DOMAINS-1:0] wake;
    logic [NUM_BANKS-1:0] bank_active;
    logic [DOMAINS-1:0] expected;
    logic [DOMAINS-1:0] expected_recent;
    logic [NUM_BANKS-1:0] expected_sleep;
    logic [DOMAINS-1:0] actual;
    bit allow;
    bit allow_sleep;
    int limit;

    active = activity();
    wake = wakes();
    bank_active = bank_activity();
    allow = rst_n && control.enable;
    allow_sleep = allow && control.bank_sleep;
    limit = effective_limit();

    // outputs of this cycle
    expected = model_open | {DOMAINS{!allow}};
    expected_sleep = ~(model_bank_open | bank_active) & {NUM_BANKS{allow_sleep && !test_mode}};
    for (int d = 0; d < DOMAINS; d++) begin
      expected_recent[d] = active[d] || (idle_count[d] < MIN_IDLE_CYCLES);
    end
    actual = {unit_clk_en, port_clk_en};
    if (group_gating !== allow) begin
      $fatal(1, "cycle %0d: group gating %b, expected %b", cycle, group_gating, allow);
    end
    if (actual !== expected) begin
      $fatal(1, "cycle %0d: enables %h, expected %h", cycle, actual, expected);
    end
    if (rst_n && {unit_recent, port_recent} !== expected_recent) begin
      $fatal(1, "cycle %0d: recent %h, expected %h", cycle, {unit_recent, port_recent},
             expected_recent);
    end
    if (bank_sleep !== expected_sleep) begin
      $fatal(1, "cycle %0d: bank sleep %b, expected %b", cycle, bank_sleep, expected_sleep);
    end
    if (model_valid && status !== model_status) begin
      $fatal(1, "cycle %0d: status %h, expected %h", cycle, status, model_status);
    end

    gate_events += $countones(enable_seen_r & ~actual);
    wake_events += $countones(~enable_seen_r & actual & {DOMAINS{rst_n}});
    sleep_events += $countones(awake_seen_r & bank_sleep);
    bank_wake_events += $countones(~awake_seen_r & ~bank_sleep & bank_wake_req);
    if (test_mode) test_mode_cycles++;
    if (!rst_n) reset_cycles++;
    if (rst_n && !rst_seen_r && active != '0) first_cycle_requests++;
    enable_seen_r <= actual;
    awake_seen_r <= ~bank_sleep;
    rst_seen_r <= rst_n;

    // state for the next cycle
    for (int d = 0; d < DOMAINS; d++) begin
      bit expire;
      expire = !active[d] && (idle_count[d] + 1 >= limit);
      if (!rst_n) idle_count[d] = 0;
      else if (expected[d] || test_mode) begin
        if (active[d]) idle_count[d] = 0;
        else if (idle_count[d] < limit) idle_count[d]++;
      end
      model_open[d] = !rst_n || !allow || wake[d] || !expire;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit expire;
      bit bank_enable;
      expire = !bank_active[b] && (bank_idle_count[b] + 1 >= limit);
      bank_enable = model_bank_open[b] || !allow_sleep;
      if (!rst_n) bank_idle_count[b] = 0;
      else if (bank_enable || bank_active_seen[b] || test_mode) begin
        if (bank_active[b]) bank_idle_count[b] = 0;
        else if (bank_active_seen[b]) bank_idle_count[b] = 1;
        else if (bank_idle_count[b] < limit) bank_idle_count[b]++;
      end
      model_bank_open[b]  = !rst_n || !allow_sleep || !expire;
      bank_active_seen[b] = rst_n && bank_active[b];
    end
    if (!rst_n) begin
      model_valid  = 1'b1;
      model_status = '0;
    end else begin
      // every gate is open in test mode, whatever the enables
      model_status = {
        bank_sleep,
        ~group_clk_en & {NUM_GROUPS{!test_mode}},
        ~unit_clk_en & {NUM_UNITS{!test_mode}},
        ~port_clk_en & {NUM_PORTS{!test_mode}}
      };
    end
    cycle++;
  end

  // buffer occupancy follows the rules of dfh_buf: cells are taken only in an awake bank
  task automatic bank_step(input int alloc_pct, input int free_pct);
    int b = $urandom_range(NUM_BANKS - 1);
    bank_wake_req = '0;
    if ($urandom_range(99) < alloc_pct) begin
      if (!bank_sleep[b] && bank_cells[b] < CELLS_PER_BANK) begin
        bank_cells[b] = bank_cells[b] +
            BANK_CELLS_W'($urandom_range(1, (CELLS_PER_BANK - bank_cells[b] < 4) ?
                                         CELLS_PER_BANK - bank_cells[b] : 4));
      end else if (bank_sleep[b]) begin
        bank_wake_req[b] = 1'b1;
      end
    end else if ($urandom_range(99) < free_pct) begin
      if (bank_cells[b] != 0) begin
        bank_cells[b] = bank_cells[b] -
            BANK_CELLS_W'($urandom_range(1, (bank_cells[b] < 8) ? int'(bank_cells[b]) : 8));
      end
    end
  endtask

  // activity planned for the next cycle, which the wakes of this cycle announce
  logic [NUM_PORTS-1:0] next_port_busy = '0;
  logic [NUM_UNITS-1:0] next_unit_req = '0;
  logic [NUM_UNITS-1:0] next_unit_busy = '0;

  task automatic quiet_inputs();
    port_wake = '0;
    port_busy = '0;
    unit_wake = '0;
    unit_req = '0;
    next_port_busy = '0;
    next_unit_req = '0;
    next_unit_busy = '0;
    unit_busy = '0;
    group_write = '0;
    bank_wake_req = '0;
  endtask

  function automatic logic [31:0] sparse(input int pct);
    for (int i = 0; i < 32; i++) begin
      sparse[i] = ($urandom_range(999) < pct);
    end
  endfunction

  // a few wakes announce nothing, to check that a wake alone opens the gate for one cycle
  task automatic random_inputs(input int pct);
    port_busy = next_port_busy;
    unit_req = next_unit_req;
    unit_busy = next_unit_busy;
    next_port_busy = NUM_PORTS'(sparse(pct));
    next_unit_req = NUM_UNITS'(sparse(pct));
    next_unit_busy = NUM_UNITS'(sparse(pct));
    port_wake = next_port_busy | NUM_PORTS'(sparse(pct / 4));
    unit_wake = next_unit_req | next_unit_busy | NUM_UNITS'(sparse(pct / 4));
    group_write = NUM_GROUPS'(sparse(pct));
  endtask

  task automatic next_cycle();
    @(negedge clk);
  endtask

  // cycles from the last request until port 0 is gated
  task automatic measure_threshold(input int idle);
    int count = 0;
    idle_cycles  = IDLE_W'(idle);
    port_wake[0] = 1'b1;
    next_cycle();
    port_wake[0] = 1'b0;
    port_busy[0] = 1'b1;
    next_cycle();
    port_busy[0] = 1'b0;
    while (port_clk_en[0]) begin
      count++;
      if (count > idle + MIN_IDLE_CYCLES + 4)
        $fatal(1, "port 0 never gated at threshold %0d", idle);
      next_cycle();
    end
    if (count != ((idle < MIN_IDLE_CYCLES) ? MIN_IDLE_CYCLES : idle)) begin
      $fatal(1, "threshold %0d gated after %0d idle cycles", idle, count);
    end
    $display("threshold %0d: gated after %0d idle cycles", idle, count);
  endtask

  initial begin
    int seed;
    int reset_hold;
    int thresholds [8] = '{0, 1, 15, 16, 17, 40, 300, 1000};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    rst_n = 1'b0;
    test_mode = 1'b0;
    control = '0;
    idle_cycles = IDLE_W'(16);
    bank_cells = '0;
    enable_seen_r = '1;
    awake_seen_r = '1;
    rst_seen_r = 1'b0;
    gate_events = 0;
    wake_events = 0;
    sleep_events = 0;
    bank_wake_events = 0;
    test_mode_cycles = 0;
    reset_cycles = 0;
    first_cycle_requests = 0;
    quiet_inputs();

    // random traffic under reset, then a request in the first cycle after it
    for (int i = 0; i < 4; i++) begin
      random_inputs(300);
      next_cycle();
    end
    control.enable = 1'b1;
    control.bank_sleep = 1'b1;
    rst_n = 1'b1;
    quiet_inputs();
    port_busy[3] = 1'b1;
    unit_req[UNIT_SEQ] = 1'b1;
    group_write[5] = 1'b1;
    next_cycle();
    quiet_inputs();
    repeat (40) next_cycle();
    if (port_clk_en != '0 || unit_clk_en != '0 || group_clk_en != '0) begin
      $fatal(1, "blocks still clocked after 40 idle cycles");
    end
    if (bank_sleep != 8'hFC)
      $fatal(1, "banks %b asleep, expected all but banks 0 and 1", bank_sleep);

    // thresholds
    foreach (thresholds[i]) measure_threshold(thresholds[i]);

    // a busy block stays clocked however long it is busy
    idle_cycles = IDLE_W'(20);
    unit_wake[UNIT_OUT] = 1'b1;
    next_cycle();
    unit_wake[UNIT_OUT] = 1'b0;
    unit_busy[UNIT_OUT] = 1'b1;
    repeat (200) begin
      next_cycle();
      if (!unit_clk_en[UNIT_OUT]) $fatal(1, "busy unit gated");
    end
    unit_busy[UNIT_OUT] = 1'b0;
    repeat (30) next_cycle();
    if (unit_clk_en[UNIT_OUT]) $fatal(1, "unit still clocked after going idle");

    // test mode acts at the gates alone and leaves the enables as they are
    test_mode = 1'b1;
    repeat (50) next_cycle();
    if (port_clk_en != '0 || unit_clk_en != '0 || !group_gating) begin
      $fatal(1, "test mode changed the enables");
    end
    test_mode = 1'b0;
    repeat (30) next_cycle();

    // banks: cells held in a bank keep it awake, an empty bank sleeps, a wake request opens it
    bank_cells[2] = BANK_CELLS_W'(CELLS_PER_BANK);
    next_cycle();
    bank_cells[0] = BANK_CELLS_W'(CELLS_PER_BANK);
    repeat (30) next_cycle();
    if (bank_sleep[0] || bank_sleep[2] || bank_sleep[1] || bank_sleep[3])
      $fatal(1, "full banks or the spares asleep");
    bank_wake_req[6] = 1'b1;
    next_cycle();
    if (bank_sleep[6]) $fatal(1, "bank 6 asleep in the cycle of its wake request");
    bank_wake_req = '0;
    bank_cells[6] = BANK_CELLS_W'(3);
    repeat (100) next_cycle();
    if (bank_sleep[6]) $fatal(1, "bank 6 asleep while holding cells");
    bank_cells[6] = '0;
    bank_cells[0] = '0;
    bank_cells[2] = '0;
    repeat (30) next_cycle();

    // random traffic with threshold, control, test mode and reset changes
    for (int i = 0; i < RANDOM_CYCLES; i++) begin
      int pct = (i % 20000 < 10000) ? 5 : 60;
      random_inputs(pct);
      bank_step(30, 30);
      if ($urandom_range(1999) == 0) idle_cycles = IDLE_W'($urandom_range(40));
      if ($urandom_range(4999) == 0) control.enable = !control.enable;
      if ($urandom_range(4999) == 0) control.bank_sleep = !control.bank_sleep;
      if ($urandom_range(3999) == 0) test_mode = 1'b1;
      else if (test_mode && $urandom_range(99) == 0) test_mode = 1'b0;
      if ($urandom_range(2999) == 0) begin
        reset_hold = $urandom_range(1, 3);
        rst_n = 1'b0;
        repeat (reset_hold) begin
          random_inputs(200);
          next_cycle();
        end
        rst_n = 1'b1;
        random_inputs(500);
      end
      next_cycle();
      if (i % 20000 == 19999) begin
        control.enable = 1'b1;
        control.bank_sleep = 1'b1;
        test_mode = 1'b0;
      end
    end

    quiet_inputs();
    repeat (5) next_cycle();

    $display("gate events %0d, wake events %0d, bank sleeps %0d, bank wakes %0d", gate_events,
             wake_events, sleep_events, bank_wake_events);
    $display("test mode cycles %0d, reset cycles %0d, requests in a first cycle %0d",
             test_mode_cycles, reset_cycles, first_cycle_requests);
    if (gate_events < 100 || wake_events < 100 || sleep_events < 10 || bank_wake_events < 10
        || test_mode_cycles < 50 || reset_cycles < 5 || first_cycle_requests < 3) begin
      $fatal(1, "a case was not reached");
    end
    $display("PASS tb_dfh_pmu");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "watchdog");
  end

endmodule
