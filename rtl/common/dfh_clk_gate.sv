module dfh_clk_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_mode,
    output logic o_clk
);

  logic enable_latched;

  // transparent while the clock is low, so the enable cannot glitch the high phase
  always_latch begin
    if (!i_clk) begin
      enable_latched = i_enable | i_test_mode;
    end
  end

  assign o_clk = i_clk & enable_latched;

endmodule
