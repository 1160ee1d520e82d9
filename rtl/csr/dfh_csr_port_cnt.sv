module dfh_csr_port_cnt
  import dfh_pkg::*;
#(
    localparam int COUNTER_W = CSR_DATA_W,
    localparam int COUNTER_INDEX_W = $clog2(NUM_PORT_COUNTERS)
) (
    input logic i_clk,
    input logic i_read_clk,
    input logic i_rst_n,

    input logic [NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] i_inc,

    input  logic [         PORT_W-1:0] i_read_port,
    input  logic [COUNTER_INDEX_W-1:0] i_read_counter,
    output logic [      COUNTER_W-1:0] o_read_value,

    output logic o_busy
);

  logic [NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0]                inc_r;
  logic [NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0][COUNTER_W-1:0] count_r;

  // pulses are registered before the increment
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inc_r   <= '0;
      count_r <= '0;
    end else begin
      inc_r <= i_inc;
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int k = 0; k < NUM_PORT_COUNTERS; k++) begin
          if (inc_r[port][k]) begin
            count_r[port][k] <= count_r[port][k] + 1'b1;
          end
        end
      end
    end
  end

  assign o_busy = (inc_r != '0);

  // read, registered on the clock of the read engine, because the counters stop between pulses
  always_ff @(posedge i_read_clk) begin
    o_read_value <= count_r[i_read_port][i_read_counter];
  end

`ifndef SYNTHESIS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_check
    for (genvar k = 0; k < NUM_PORT_COUNTERS; k++) begin : g_counter_check
      property p_moves_only_on_pulse;
        @(posedge i_clk) disable iff (!i_rst_n) $past(
            i_rst_n
        ) && !$past(
            inc_r[port][k]
        ) |-> $stable(
            count_r[port][k]
        );
      endproperty
      a_moves_only_on_pulse :
      assert property (p_moves_only_on_pulse);
    end
  end
`endif

endmodule
