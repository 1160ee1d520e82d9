module dfh_rcv_time
  import dfh_rcv_pkg::*;
#(
    parameter int CYCLES_PER_US = 384,
    // two wraps of the low time bits outlast every bucket fill (255 tokens of 65,535 us)
    parameter int LAP_BIT = 24
) (
    input logic i_clk,
    input logic i_rst_n,

    // clock enable of the recovery engine
    input logic i_engine_clk_en,

    output logic [TICK_W-1:0] o_now_us,
    output logic              o_step,
    output logic              o_long_stop
);

  localparam int PRESCALE_W = $clog2(CYCLES_PER_US);
  localparam int LAPS_W = 2;

  logic [PRESCALE_W-1:0] prescale_r;
  logic [TICK_W-1:0] now_r;
  logic [LAPS_W-1:0] laps_r;
  logic step;
  logic lap;

  assign step = (32'(prescale_r) == CYCLES_PER_US - 1);
  assign lap  = step && (now_r[LAP_BIT-1:0] == '1);

  // microseconds
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
      now_r <= '0;
    end else if (step) begin
      prescale_r <= '0;
      now_r <= now_r + 1'b1;
    end else begin
      prescale_r <= prescale_r + 1'b1;
    end
  end

  // laps of the low time bits while the engine is stopped, saturating at two
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      laps_r <= '0;
    end else if (i_engine_clk_en) begin
      laps_r <= '0;
    end else if (lap && !laps_r[1]) begin
      laps_r <= laps_r + 1'b1;
    end
  end

  assign o_now_us = now_r;
  assign o_step = step;
  assign o_long_stop = laps_r[1];

endmodule
