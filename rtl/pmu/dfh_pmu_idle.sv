module dfh_pmu_idle
  import dfh_pmu_pkg::*;
#(
    // activity may arrive without a wake in the cycle before
    parameter bit UNANNOUNCED = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    input logic              i_allow,
    input logic [IDLE_W-1:0] i_limit,

    input  logic i_wake,
    input  logic i_request,
    input  logic i_busy,
    output logic o_enable,
    output logic o_recent
);

  logic              active;
  logic              expire;
  logic              enable_r;
  logic [IDLE_W-1:0] idle_r;
  logic [  IDLE_W:0] idle_next;
  logic              count_clk;

  assign active = i_request || i_busy;
  assign idle_next = {1'b0, idle_r} + 1'b1;
  assign expire = !active && (idle_next >= {1'b0, i_limit});

  // The enable is a flop, so a gate never waits on the activity logic. A wake opens the gate
  // for the next cycle, and activity keeps it open for the next cycle at least.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b1;
    end else begin
      enable_r <= !i_allow || i_wake || !expire;
    end
  end

  assign o_enable = enable_r || !i_allow;

  // idle count, clocked with the block
  logic count_enable;
  logic late_active;

  if (UNANNOUNCED) begin : g_late
    logic active_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        active_r <= 1'b0;
      end else begin
        active_r <= active;
      end
    end

    assign late_active  = active_r;
    assign count_enable = o_enable || active_r;
  end else begin : g_announced
    assign late_active  = 1'b0;
    assign count_enable = o_enable;
  end

  dfh_clk_gate u_count_gate (
      .i_clk      (i_clk),
      .i_enable   (count_enable),
      .i_test_mode(i_test_mode),
      .o_clk      (count_clk)
  );

  // Activity in a gated cycle is seen one cycle late, and that cycle then counts as the first
  // idle one.
  always_ff @(posedge count_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else if (active) begin
      idle_r <= '0;
    end else if (late_active) begin
      idle_r <= IDLE_W'(1);
    end else if (idle_r < i_limit) begin
      idle_r <= idle_next[IDLE_W-1:0];
    end
  end

  // active now or within the drain time of the deepest pipeline
  assign o_recent = active || (idle_r < IDLE_W'(MIN_IDLE_CYCLES));

`ifndef SYNTHESIS
  // an announced block is active only while its gate is open
  if (!UNANNOUNCED) begin : g_announced_check
    property p_active_enabled;
      @(posedge i_clk) disable iff (!i_rst_n) active |-> o_enable;
    endproperty
    a_active_enabled :
    assert property (p_active_enabled);
  end
`endif

endmodule
