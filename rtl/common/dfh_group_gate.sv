module dfh_group_gate
  import dfh_pkg::*;
#(
    parameter int GROUPS  = NUM_GROUPS,
    parameter int STATE_W = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gating,

    // groups written in this cycle
    input logic [GROUPS-1:0] i_write,

    output logic [GROUPS-1:0] o_clk_en,
    output logic [GROUPS-1:0] o_clk,

    // group state, read by the checks only
    input logic [GROUPS-1:0][STATE_W-1:0] i_state_nxt,
    input logic [GROUPS-1:0][STATE_W-1:0] i_state_r
);

  // every gate stays open in reset, so the group registers take their reset values
  assign o_clk_en = i_write | {GROUPS{!i_gating || !i_rst_n}};

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    dfh_clk_gate u_gate (
        .i_clk      (i_clk),
        .i_enable   (o_clk_en[group]),
        .i_test_mode(i_test_mode),
        .o_clk      (o_clk[group])
    );
  end

`ifndef SYNTHESIS
  // a group whose gate stays closed keeps its state
  for (genvar group = 0; group < GROUPS; group++) begin : g_group_check
    property p_group_unwritten;
      @(posedge i_clk) disable iff (!i_rst_n) !i_write[group] |-> (i_state_nxt[group] == i_state_r[group]);
    endproperty
    a_group_unwritten :
    assert property (p_group_unwritten);
  end
`endif

endmodule
