module dfh_lkp_arb_props #(
    parameter int PORTS = 8
) (
    input logic             i_clk,
    input logic             i_rst_n,
    input logic [PORTS-1:0] i_valid,
    input logic [PORTS-1:0] i_ready,
    input logic             i_stall,
    input logic             i_free_slot
);

  localparam int PASS_W = $clog2(PORTS + 1);

  logic [PORTS-1:0] held_r;
  logic [PORTS-1:0][PASS_W-1:0] passed_r;

  // a summary offered and not taken is still offered in the next cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= i_valid & ~i_ready;
    end
  end

  // grants to other ports while a port waits
  always_ff @(posedge i_clk) begin
    for (int port = 0; port < PORTS; port++) begin
      if (!i_rst_n || !i_valid[port] || i_ready[port]) begin
        passed_r[port] <= '0;
      end else if ((i_ready != '0) && (32'(passed_r[port]) < PORTS)) begin
        passed_r[port] <= passed_r[port] + 1'b1;
      end
    end
  end

  a_arb_offer_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r & ~i_valid) == '0);

  a_arb_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ready & (i_ready - 1'b1)) == '0);

  a_arb_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_ready & ~i_valid) == '0);

  a_arb_work_conserving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_valid == '0) || i_stall || i_free_slot || (i_ready != '0));

  a_arb_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_free_slot || (i_ready == '0));

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    a_arb_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(passed_r[port]) < PORTS);
  end

endmodule
