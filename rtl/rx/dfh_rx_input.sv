module dfh_rx_input
  import dfh_pkg::*;
  import dfh_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_test_mode,

    input logic [TIME_W-1:0] i_ptp_time_ns,

    input logic                  i_rx_tvalid,
    input logic [MAC_DATA_W-1:0] i_rx_tdata,
    input logic [MAC_KEEP_W-1:0] i_rx_tkeep,
    input logic                  i_rx_tlast,
    input logic                  i_rx_tuser,

    // beat to the gated stages, taken at every edge that i_run lets through
    input  logic      i_clk_en,
    input  logic      i_run,
    output logic      o_beat_valid,
    output mac_beat_t o_beat,
    output logic      o_wake
);

  // input register
  logic                       in_valid_r;
  mac_beat_t                  in_beat_r;
  logic      [MAC_DATA_W-1:0] keep_bits;
  logic                       in_clk;
  logic                       control_clk;

  always_comb begin
    for (int i = 0; i < MAC_KEEP_W; i++) begin
      keep_bits[8*i+:8] = {8{i_rx_tkeep[i]}};
    end
  end

  always_ff @(posedge control_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_rx_tvalid;
    end
  end

  // the wide beat registers only see a clock edge when a beat arrives
  dfh_clk_gate u_in_gate (
      .i_clk      (i_clk),
      .i_enable   (i_rx_tvalid),
      .i_test_mode(i_test_mode),
      .o_clk      (in_clk)
  );

  always_ff @(posedge in_clk) begin
    in_beat_r.data      <= i_rx_tdata & keep_bits;
    in_beat_r.keep      <= i_rx_tkeep;
    in_beat_r.last      <= i_rx_tlast;
    in_beat_r.user      <= i_rx_tuser;
    in_beat_r.init_done <= i_init_done;
    in_beat_r.time_ns   <= i_ptp_time_ns;
  end

  // elastic buffer, bypassed while it is empty and the gated stages run
  mac_beat_t                  held_r         [HOLD_BEATS];
  logic      [HOLD_PTR_W-1:0] held_wr_r;
  logic      [HOLD_PTR_W-1:0] held_rd_r;
  logic                       held_empty;
  logic                       held_full;
  logic                       push;
  logic                       pop;
  logic                       held_enable;
  logic                       control_enable;
  logic                       held_clk;

  assign held_empty     = (held_wr_r == held_rd_r);
  assign held_full      = (held_wr_r - held_rd_r) == HOLD_PTR_W'(HOLD_BEATS);
  assign push           = in_valid_r && !(i_run && held_empty);
  assign pop            = i_run && !held_empty;

  // the valid flag and the pointers change only with a beat in the register or the buffer
  assign control_enable = i_rx_tvalid || in_valid_r || !held_empty || !i_rst_n;

  dfh_clk_gate u_control_gate (
      .i_clk      (i_clk),
      .i_enable   (control_enable),
      .i_test_mode(i_test_mode),
      .o_clk      (control_clk)
  );

  always_ff @(posedge control_clk) begin
    if (!i_rst_n) begin
      held_wr_r <= '0;
      held_rd_r <= '0;
    end else begin
      if (push) begin
        held_wr_r <= held_wr_r + 1'b1;
      end
      if (pop) begin
        held_rd_r <= held_rd_r + 1'b1;
      end
    end
  end

  // The enable leaves out the test mode that push sees through i_run, so it covers every push
  // while the gate itself adds the test mode.
  assign held_enable = in_valid_r && !(i_clk_en && held_empty);

  dfh_clk_gate u_held_gate (
      .i_clk      (i_clk),
      .i_enable   (held_enable),
      .i_test_mode(i_test_mode),
      .o_clk      (held_clk)
  );

  always_ff @(posedge held_clk) begin
    if (push) begin
      held_r[held_wr_r[HOLD_PTR_W-2:0]] <= in_beat_r;
    end
  end

  assign o_beat_valid = held_empty ? in_valid_r : 1'b1;
  assign o_beat       = held_empty ? in_beat_r : held_r[held_rd_r[HOLD_PTR_W-2:0]];
  assign o_wake       = i_rx_tvalid;

`ifndef SYNTHESIS
  property p_keep_contiguous;
    @(posedge i_clk) disable iff (!i_rst_n) i_rx_tvalid |-> ((i_rx_tkeep & (i_rx_tkeep + 1'b1)) == '0);
  endproperty
  a_keep_contiguous :
  assert property (p_keep_contiguous);

  property p_full_beat_before_last;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rx_tvalid && !i_rx_tlast) |-> (i_rx_tkeep == '1);
  endproperty
  a_full_beat_before_last :
  assert property (p_full_beat_before_last);

  // a beat is never dropped for want of room, so the wake must come within HOLD_BEATS cycles
  property p_held_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> !held_full || pop;
  endproperty
  a_held_no_overflow :
  assert property (p_held_no_overflow);

  // every push and every pointer or valid change finds its gate open
  property p_held_gate_open;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> held_enable;
  endproperty
  a_held_gate_open :
  assert property (p_held_gate_open);

  property p_control_gate_open;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rx_tvalid || push || pop) |-> control_enable;
  endproperty
  a_control_gate_open :
  assert property (p_control_gate_open);

  property p_held_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) (held_wr_r - held_rd_r) <= HOLD_PTR_W'(HOLD_BEATS);
  endproperty
  a_held_in_order :
  assert property (p_held_in_order);
`endif

endmodule
