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

    // ports
    input  logic [NUM_PORTS-1:0] i_port_wake,
    input  logic [NUM_PORTS-1:0] i_port_busy,
    output logic [NUM_PORTS-1:0] o_port_clk_en,

    // central units, indexed by unit_e
    input  logic [NUM_UNITS-1:0] i_unit_req,
    input  logic [NUM_UNITS-1:0] i_unit_busy,
    output logic [NUM_UNITS-1:0] o_unit_clk_en,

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

  assign allow_gate = i_rst_n && !i_test_mode && i_control.enable;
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
        .i_request  (i_port_wake[p]),
        .i_busy     (i_port_busy[p]),
        .o_enable   (o_port_clk_en[p])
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
        .i_request  (i_unit_req[u]),
        .i_busy     (i_unit_busy[u]),
        .o_enable   (o_unit_clk_en[u])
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

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    dfh_pmu_idle u_idle (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_test_mode(i_test_mode),
        .i_allow    (allow_sleep),
        .i_limit    (limit),
        .i_request  (i_bank_wake_req[b] || spare[b]),
        .i_busy     (!bank_empty[b]),
        .o_enable   (bank_awake[b])
    );
  end

  assign o_bank_sleep = ~bank_awake;

  // status, clocked only when a bit changes
  pmu_status_t status_r;
  pmu_status_t status_nxt;
  logic        status_clk;

  assign status_nxt = '{
          banks_asleep: o_bank_sleep,
          groups_gated: ~i_group_clk_en,
          units_gated: ~o_unit_clk_en,
          ports_gated: ~o_port_clk_en
      };

  dfh_clk_gate u_status_gate (
      .i_clk      (i_clk),
      .i_enable   ((status_nxt != status_r) || !i_rst_n),
      .i_test_mode(i_test_mode),
      .o_clk      (status_clk)
  );

  always_ff @(posedge status_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= status_nxt;
    end
  end

  assign o_status = status_r;

  logic [29:0] unused_control;

  assign unused_control = i_control.reserved;

`ifndef SYNTHESIS
  // reset and test mode open every gate
  property p_reset_opens;
    @(posedge i_clk) !i_rst_n |-> (&o_port_clk_en && &o_unit_clk_en && !o_group_gating
        && (o_bank_sleep == '0));
  endproperty
  a_reset_opens :
  assert property (p_reset_opens);

  property p_test_mode_opens;
    @(posedge i_clk) i_test_mode |-> (&o_port_clk_en && &o_unit_clk_en && !o_group_gating
        && (o_bank_sleep == '0));
  endproperty
  a_test_mode_opens :
  assert property (p_test_mode_opens);

  // a request is served in its own cycle
  property p_port_wake_served;
    @(posedge i_clk) disable iff (!i_rst_n) ((i_port_wake | i_port_busy) & ~o_port_clk_en) == '0;
  endproperty
  a_port_wake_served :
  assert property (p_port_wake_served);

  property p_unit_req_served;
    @(posedge i_clk) disable iff (!i_rst_n) ((i_unit_req | i_unit_busy) & ~o_unit_clk_en) == '0;
  endproperty
  a_unit_req_served :
  assert property (p_unit_req_served);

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
