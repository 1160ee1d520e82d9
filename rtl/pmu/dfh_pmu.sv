module dfh_pmu
  import dfh_pkg::*;
  import dfh_pmu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // registers
    input  pmu_control_t              i_control,
    input  logic         [IDLE_W-1:0] i_idle_cycles,
    output pmu_status_t               o_status,

    // ports, woken by a beat at the input stage
    input  logic [NUM_PORTS-1:0] i_port_wake,
    input  logic [NUM_PORTS-1:0] i_port_busy,
    output logic [NUM_PORTS-1:0] o_port_clk_en,
    output logic [NUM_PORTS-1:0] o_port_recent,

    // central units, indexed by unit_e, woken a cycle ahead of their requests
    input  logic [NUM_UNITS-1:0] i_unit_wake,
    input  logic [NUM_UNITS-1:0] i_unit_req,
    input  logic [NUM_UNITS-1:0] i_unit_busy,
    output logic [NUM_UNITS-1:0] o_unit_clk_en,
    output logic [NUM_UNITS-1:0] o_unit_recent,

    // channel groups of 64, gated by their own write enables in the units
    output logic                  o_group_gating,
    input  logic [NUM_GROUPS-1:0] i_group_clk_en,

    // buffer banks
    input  logic [NUM_BANKS-1:0][BANK_CELLS_W-1:0] i_bank_cells,
    input  logic [NUM_BANKS-1:0]                   i_bank_wake_req,
    output logic [NUM_BANKS-1:0]                   o_bank_sleep
);

  // gating policy
  logic              allow_gate;
  logic              allow_sleep;
  logic [IDLE_W-1:0] limit;

  // Test mode is left to the gates, so that it never enters an enable path.
  assign allow_gate = i_rst_n && i_control.enable;
  assign allow_sleep = allow_gate && i_control.bank_sleep;

  // short thresholds would stop a unit while its pipeline still holds work
  assign limit = (i_idle_cycles < IDLE_W'(MIN_IDLE_CYCLES)) ? IDLE_W'(MIN_IDLE_CYCLES) : i_idle_cycles;

  // ports
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    dfh_pmu_idle u_idle (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_test_mode(i_test_mode),
        .i_allow    (allow_gate),
        .i_limit    (limit),
        .i_wake     (i_port_wake[p]),
        .i_request  (1'b0),
        .i_busy     (i_port_busy[p]),
        .o_enable   (o_port_clk_en[p]),
        .o_recent   (o_port_recent[p])
    );
  end

  // central units
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    dfh_pmu_idle u_idle (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_test_mode(i_test_mode),
        .i_allow    (allow_gate),
        .i_limit    (limit),
        .i_wake     (i_unit_wake[u]),
        .i_request  (i_unit_req[u]),
        .i_busy     (i_unit_busy[u]),
        .o_enable   (o_unit_clk_en[u]),
        .o_recent   (o_unit_recent[u])
    );
  end

  // A group gate opens exactly in the cycles that write the group, which the units know and
  // the power manager does not, so only the permission is given here.
  assign o_group_gating = allow_gate;

  // bank occupancy
  logic [NUM_BANKS-1:0] bank_empty;
  logic [NUM_BANKS-1:0] bank_partial;
  logic [NUM_BANKS-1:0] spare;
  logic [NUM_BANKS-1:0] first_empty;
  logic [NUM_BANKS-1:0] second_empty;
  logic [NUM_BANKS-1:0] other_empty;
  logic no_partial;
  logic one_partial;
  logic [NUM_BANKS-1:0] bank_awake;
  logic [NUM_BANKS-1:0] bank_request;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_empty[b]   = (i_bank_cells[b] == '0);
      bank_partial[b] = !bank_empty[b] && (i_bank_cells[b] != BANK_CELLS_W'(CELLS_PER_BANK));
    end
  end

  // Two banks with free cells stay awake, partly used ones first and then the lowest empty
  // ones. With fewer, dfh_buf asks for a wake every time the idle count expires.
  assign first_empty = bank_empty & (~bank_empty + 1'b1);
  assign other_empty = bank_empty & ~first_empty;
  assign second_empty = other_empty & (~other_empty + 1'b1);
  assign no_partial = (bank_partial == '0);
  assign one_partial = ((bank_partial & (bank_partial - 1'b1)) == '0);
  assign spare = (one_partial ? first_empty : '0) | (no_partial ? second_empty : '0);
  assign bank_request = i_bank_wake_req | spare;

  // A bank wakes in the cycle it is asked for, so its request bypasses the registered enable. Bank
  // sleep is no clock enable, so test mode wakes the banks here.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic bank_enable;
    logic unused_recent;

    dfh_pmu_idle #(
        .UNANNOUNCED(1'b1)
    ) u_idle (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_test_mode(i_test_mode),
        .i_allow    (allow_sleep),
        .i_limit    (limit),
        .i_wake     (1'b0),
        .i_request  (bank_request[b]),
        .i_busy     (!bank_empty[b]),
        .o_enable   (bank_enable),
        .o_recent   (unused_recent)
    );

    assign bank_awake[b] = bank_enable || bank_request[b] || !bank_empty[b] || i_test_mode;
  end

  assign o_bank_sleep = ~bank_awake;

  // status
  logic [ NUM_PORTS-1:0] ports_gated_r;
  logic [ NUM_UNITS-1:0] units_gated_r;
  logic [NUM_GROUPS-1:0] groups_gated_r;
  logic [ NUM_BANKS-1:0] banks_asleep_r;
  logic                  gates_changed;
  logic                  groups_may_change;
  logic                  status_clk;

  // Port, unit and group bits take a gated clock. Their enables are flops, and no group is clocked
  // while both units that hold group flops are stopped, so that case needs no compare. Test mode
  // opens the status gate with the others and clears the bits, as every gate is then open.
  assign gates_changed = ((~o_port_clk_en ^ ports_gated_r) != '0) ||
      ((~o_unit_clk_en ^ units_gated_r) != '0);
  assign groups_may_change = o_unit_clk_en[UNIT_GAP] || o_unit_clk_en[UNIT_OUT] ||
      (groups_gated_r != '1);

  dfh_clk_gate u_status_gate (
      .i_clk      (i_clk),
      .i_enable   (gates_changed || groups_may_change || !i_rst_n),
      .i_test_mode(i_test_mode),
      .o_clk      (status_clk)
  );

  always_ff @(posedge status_clk) begin
    if (!i_rst_n) begin
      ports_gated_r  <= '0;
      units_gated_r  <= '0;
      groups_gated_r <= '0;
    end else begin
      ports_gated_r  <= ~o_port_clk_en & {NUM_PORTS{!i_test_mode}};
      units_gated_r  <= ~o_unit_clk_en & {NUM_UNITS{!i_test_mode}};
      groups_gated_r <= ~i_group_clk_en & {NUM_GROUPS{!i_test_mode}};
    end
  end

  // a sleeping bank can wake in any cycle, so its bits are clocked every cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      banks_asleep_r <= '0;
    end else begin
      banks_asleep_r <= o_bank_sleep;
    end
  end

  assign o_status = '{
          banks_asleep: banks_asleep_r,
          groups_gated: groups_gated_r,
          units_gated: units_gated_r,
          ports_gated: ports_gated_r
      };

  logic [29:0] unused_control;

  assign unused_control = i_control.reserved;

`ifndef SYNTHESIS
  // reset opens every gate
  property p_reset_opens;
    @(posedge i_clk) !i_rst_n |-> (&o_port_clk_en && &o_unit_clk_en && !o_group_gating
        && (o_bank_sleep == '0));
  endproperty
  a_reset_opens :
  assert property (p_reset_opens);

  // a wake opens the gate for the next cycle
  logic [NUM_PORTS-1:0] port_wake_r;
  logic [NUM_UNITS-1:0] unit_wake_r;

  always_ff @(posedge i_clk) begin
    port_wake_r <= i_port_wake;
    unit_wake_r <= i_unit_wake;
  end

  property p_wake_opens;
    @(posedge i_clk) disable iff (!i_rst_n) ((port_wake_r & ~o_port_clk_en) == '0) &&
        ((unit_wake_r & ~o_unit_clk_en) == '0);
  endproperty
  a_wake_opens :
  assert property (p_wake_opens);

  // work finds its clock running
  property p_port_busy_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) (i_port_busy & ~o_port_clk_en) == '0;
  endproperty
  a_port_busy_clocked :
  assert property (p_port_busy_clocked);

  property p_unit_work_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) ((i_unit_req | i_unit_busy) & ~o_unit_clk_en) == '0;
  endproperty
  a_unit_work_clocked :
  assert property (p_unit_work_clocked);

  // without permission every group gate is open
  property p_groups_open;
    @(posedge i_clk) !o_group_gating |-> &i_group_clk_en;
  endproperty
  a_groups_open :
  assert property (p_groups_open);

  // a bank that holds cells or asks to wake is awake
  property p_held_bank_awake;
    @(posedge i_clk) disable iff (!i_rst_n) ((~bank_empty | i_bank_wake_req) & o_bank_sleep) == '0;
  endproperty
  a_held_bank_awake :
  assert property (p_held_bank_awake);

  // some awake bank has free cells whenever any bank has
  logic [NUM_BANKS-1:0] bank_free;
  logic [NUM_BANKS-1:0] bank_over;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      bank_free[b] = (i_bank_cells[b] < BANK_CELLS_W'(CELLS_PER_BANK));
      bank_over[b] = (i_bank_cells[b] > BANK_CELLS_W'(CELLS_PER_BANK));
    end
  end

  property p_free_bank_awake;
    @(posedge i_clk) disable iff (!i_rst_n) (bank_free != '0) |-> ((bank_free & ~o_bank_sleep) != '0);
  endproperty
  a_free_bank_awake :
  assert property (p_free_bank_awake);

  property p_bank_cells_range;
    @(posedge i_clk) disable iff (!i_rst_n) bank_over == '0;
  endproperty
  a_bank_cells_range :
  assert property (p_bank_cells_range);
`endif

endmodule
