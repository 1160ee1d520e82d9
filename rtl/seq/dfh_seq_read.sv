module dfh_seq_read
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input logic     i_pkt_valid,
    input seq_pkt_t i_pkt,

    // rows ahead in the pipeline, newest first
    input logic                      i_decide_valid,
    input logic      [CHANNEL_W-1:0] i_decide_channel,
    input logic                      i_decided_valid,
    input logic      [CHANNEL_W-1:0] i_decided_channel,
    input seq_core_t                 i_decided_core,
    input logic                      i_write_valid,
    input logic      [CHANNEL_W-1:0] i_write_channel,
    input seq_row_t                  i_write_row,
    input seq_row_t                  i_written_row,

    // stage 1
    output logic                  o_valid,
    output seq_pkt_t              o_pkt,
    output logic                  o_narrow,
    output logic     [ SEQ_W-1:0] o_end,
    output logic     [NEED_W-1:0] o_need,
    output seq_row_t              o_row,
    output logic                  o_same,
    output logic     [ SEQ_W-1:0] o_own_cover
);

  localparam logic [CHANNEL_W-1:0] LAST_CHANNEL = CHANNEL_W'(NUM_CHANNELS - 1);

  // initialization walk
  logic                     init_active_r;
  logic     [CHANNEL_W-1:0] init_addr_r;

  // state ram
  logic                     ram_wr_en;
  logic     [CHANNEL_W-1:0] ram_wr_addr;
  seq_row_t                 ram_wr_data;
  seq_row_t                 ram_rd_data;

  // stage 1
  logic                     match_d_r;
  logic                     match_t_r;
  logic                     match_h1_r;
  logic     [    SEQ_W-1:0] last_plus_r;
  logic                     last_carry_r;
  logic     [   HALF_W-1:0] last_lo;
  logic                     last_sign;
  logic                     last_wrap;
  logic                     last_differs;
  logic                     last_tie;
  logic                     last_ahead;
  logic                     last_behind;
  logic                     last_forward;
  logic                     last_up;
  logic                     last_down;
  logic                     hi_inc;
  logic                     hi_dec;
  logic                     hi_same;
  logic     [   HALF_W-1:0] frontier_lo;
  logic     [   HALF_W-1:0] frontier_hi;
  logic     [   HALF_W-1:0] cover_hi;

  // initialization walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_active_r <= 1'b1;
      init_addr_r   <= '0;
    end else if (init_active_r) begin
      init_addr_r <= init_addr_r + 1'b1;
      if (init_addr_r == LAST_CHANNEL) begin
        init_active_r <= 1'b0;
      end
    end
  end

  assign o_init_done = !init_active_r;

  // state ram
  always_comb begin
    if (init_active_r) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = init_addr_r;
      ram_wr_data = '0;
    end else begin
      ram_wr_en   = i_write_valid;
      ram_wr_addr = i_write_channel;
      ram_wr_data = i_write_row;
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ROW_STATE_W),
      .LANES(1)
  ) u_state (
      .i_clk     (i_clk),
      .i_wr_en   (ram_wr_en),
      .i_wr_addr (ram_wr_addr),
      .i_wr_data (ram_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_pkt_valid),
      .i_rd_addr (i_pkt.channel),
      .o_rd_data (ram_rd_data)
  );

  // stage 0, packet-only arithmetic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= i_pkt_valid;
    end
  end

  // forwarding matches are found a stage early so that every row mux is driven from a flop
  always_ff @(posedge i_clk) begin
    match_d_r  <= i_decide_valid && (i_decide_channel == i_pkt.channel);
    match_t_r  <= i_decided_valid && (i_decided_channel == i_pkt.channel);
    match_h1_r <= i_write_valid && (i_write_channel == i_pkt.channel);
    o_same     <= o_valid && o_pkt.hit && (o_pkt.channel == i_pkt.channel);
  end

  always_ff @(posedge i_clk) begin
    o_pkt <= i_pkt;
    o_narrow <= !i_pkt.seq_64;
    o_need <= NEED_W'((LEN_W'(ITEM_HEADER_BYTES + CELL_BYTES - 1) + i_pkt.payload_len) >> 8);
    last_plus_r <= wide_add(i_pkt.last_applied, SEQ_W'(1));
    last_carry_r <= &i_pkt.last_applied[HALF_W-1:0];
  end

  // The end sequence is added in stage 1 from the registered packet, because its carry chain
  // does not fit behind the delay of the packet port.
  always_comb begin
    o_end = o_pkt.heartbeat ? o_pkt.seq : wide_add(o_pkt.seq, SEQ_W'(o_pkt.count));
  end

  // stage 1, forward rows that the read missed
  always_comb begin
    o_row = ram_rd_data;

    if (match_h1_r) begin
      o_row = i_written_row;
    end
    if (match_t_r) begin
      o_row = i_write_row;
    end
    if (match_d_r) begin
      o_row.core = i_decided_core;
    end
  end

  // A 4-byte last-applied sequence is widened here against E as read, which lacks the two
  // decisions still ahead in stages 2 and 3. They would have to move E by about 2^31 to change it.
  always_comb begin
    frontier_lo = o_row.core.frontier[HALF_W-1:0];
    frontier_hi = o_row.core.frontier[SEQ_W-1:HALF_W];
    last_lo = o_pkt.last_applied[HALF_W-1:0];
    last_wrap = (last_lo < frontier_lo);
    last_sign = last_lo[HALF_W-1] ^ frontier_lo[HALF_W-1] ^
        (last_lo[HALF_W-2:0] < frontier_lo[HALF_W-2:0]);
    last_differs = (last_lo != frontier_lo);
    last_tie = ((last_lo ^ frontier_lo) == {1'b1, {(HALF_W - 1) {1'b0}}});
    last_ahead = last_differs && (!last_sign || last_tie);
    last_behind = last_sign && !last_tie;
    last_forward = last_ahead || (last_behind && (frontier_hi == '0) && !last_wrap);
    last_up = last_ahead && last_wrap;
    last_down = !last_forward && !last_wrap && last_differs;

    // high word of L + 1, where the carry of the low word cannot meet a wrap upward
    hi_inc = last_up || (!last_down && last_carry_r);
    hi_dec = last_down && !last_carry_r;
    hi_same = !hi_inc && !hi_dec;
    cover_hi = ({HALF_W{hi_inc}} & (frontier_hi + 1'b1)) |
        ({HALF_W{hi_dec}} & (frontier_hi - 1'b1)) | ({HALF_W{hi_same}} & frontier_hi);

    o_own_cover = o_pkt.seq_64 ? last_plus_r : {cover_hi, last_plus_r[HALF_W-1:0]};
  end

`ifndef SYNTHESIS
  property p_idle_during_init;
    @(posedge i_clk) disable iff (!i_rst_n) init_active_r |-> !i_pkt_valid;
  endproperty
  a_idle_during_init :
  assert property (p_idle_during_init);
`endif

endmodule
