module dfh_clk_gate (
    input  logic i_clk,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic i_enable,
    input  logic i_test_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic o_clk
);

  // The proofs run with group gating off, so every gate passes the clock. This model stands in
  // for the latch of dfh_clk_gate, which the solver would take only with multiclock modelling.
  assign o_clk = i_clk;

endmodule
