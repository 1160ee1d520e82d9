module dfh_pmu_idle
  import dfh_pmu_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    input logic              i_allow,
    input logic [IDLE_W-1:0] i_limit,

    input  logic i_request,
    input  logic i_busy,
    output logic o_enable
);

  logic              active;
  logic [IDLE_W-1:0] idle_r;
  logic [  IDLE_W:0] idle_next;
  logic              gated_r;
  logic              settled;
  logic              count_clk;

  assign active = i_request || i_busy;
  assign idle_next = {1'b0, idle_r} + 1'b1;

  // The count only needs a clock edge when it or the gate state would change: it rests at zero
  // while the block works and at the threshold while the block is stopped.
  assign settled = active ? ((idle_r == '0) && !gated_r) :
      ((idle_r >= i_limit) && (gated_r == i_allow));

  dfh_clk_gate u_count_gate (
      .i_clk      (i_clk),
      .i_enable   (!settled || !i_rst_n),
      .i_test_mode(i_test_mode),
      .o_clk      (count_clk)
  );

  // the idle count stops at the threshold, so a stopped block costs no counting
  always_ff @(posedge count_clk) begin
    if (!i_rst_n) begin
      idle_r <= '0;
    end else if (active) begin
      idle_r <= '0;
    end else if (idle_r < i_limit) begin
      idle_r <= idle_next[IDLE_W-1:0];
    end
  end

  always_ff @(posedge count_clk) begin
    if (!i_rst_n) begin
      gated_r <= 1'b0;
    end else begin
      gated_r <= i_allow && !active && (idle_next >= {1'b0, i_limit});
    end
  end

  // a request opens the gate in its own cycle, so the block captures what arrives with it
  assign o_enable = !gated_r || active || !i_allow;

`ifndef SYNTHESIS
  // a settled count would keep its value and gate state at the next edge
  property p_settled_holds;
    @(posedge i_clk) disable iff (!i_rst_n) settled |=> $stable(
        idle_r
    ) && $stable(
        gated_r
    );
  endproperty
  a_settled_holds :
  assert property (p_settled_holds);
`endif

endmodule
