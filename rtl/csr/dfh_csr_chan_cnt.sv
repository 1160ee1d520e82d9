module dfh_csr_chan_cnt
  import dfh_pkg::*;
#(
    localparam int COUNTER_W = 64,
    localparam int COUNTER_INDEX_W = $clog2(NUM_CHANNEL_COUNTERS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_cnt_valid,
    input cnt_event_t i_cnt,

    input  logic                       i_read_valid,
    output logic                       o_read_ready,
    input  logic [      CHANNEL_W-1:0] i_read_channel,
    input  logic [COUNTER_INDEX_W-1:0] i_read_counter,
    output logic                       o_read_done,
    output logic [      COUNTER_W-1:0] o_read_value,

    output logic o_walk_done,
    output logic o_busy
);

  localparam int HALF_W = COUNTER_W / 2;
  localparam int ROW_COUNTERS = NUM_CHANNEL_COUNTERS;

  typedef logic [ROW_COUNTERS-1:0][COUNTER_W-1:0] row_t;
  typedef logic [ROW_COUNTERS-1:0][HALF_W-1:0] half_row_t;

  // one pipeline slot, an update or a register read
  typedef struct packed {
    logic                       valid;
    logic                       update;
    logic [CHANNEL_W-1:0]       channel;
    logic [COUNTER_INDEX_W-1:0] counter;
  } slot_t;

  function automatic row_t increments(input cnt_event_t cnt);
    row_t row;
    logic unused_channel;
    unused_channel = ^cnt.channel;
    row = '0;
    row[32'(CH_CNT_PACKETS_A)+32'(cnt.line)] = COUNTER_W'(cnt.packet);
    row[CH_CNT_DUPLICATES] = COUNTER_W'(cnt.duplicate);
    row[CH_CNT_GAPS] = COUNTER_W'(cnt.gap);
    row[CH_CNT_RECOVERED] = COUNTER_W'(cnt.recovered);
    row[CH_CNT_LOST] = cnt.lost;
    return row;
  endfunction

  logic                          walk_done_r;
  logic       [   CHANNEL_W-1:0] walk_index_r;

  slot_t                         in_slot;
  cnt_event_t                    in_cnt;
  logic                          read_take;

  slot_t                         p1_slot_r;
  cnt_event_t                    p1_cnt_r;
  logic       [             3:1] p1_match_r;
  row_t                          p1_inc;
  row_t                          ram_row;
  half_row_t                     p1_base_lo;
  half_row_t                     p1_base_hi;
  logic       [        HALF_W:0] p1_sum_lo         [ROW_COUNTERS];

  slot_t                         p2_slot_r;
  logic                          p2_hi_from_next_r;
  half_row_t                     p2_sum_lo_r;
  logic       [ROW_COUNTERS-1:0] p2_carry_r;
  half_row_t                     p2_base_hi_r;
  half_row_t                     p2_inc_hi_r;
  half_row_t                     p2_base_hi;
  row_t                          p2_row;

  slot_t                         p3_slot_r;
  row_t                          p3_row_r;

  row_t                          p4_row_r;

  logic                          ram_wr_en;
  logic       [   CHANNEL_W-1:0] ram_wr_addr;
  row_t                          ram_wr_data;

  // initialization walk
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_done_r  <= 1'b0;
      walk_index_r <= '0;
    end else if (!walk_done_r) begin
      walk_index_r <= walk_index_r + 1'b1;
      if (32'(walk_index_r) == NUM_CHANNELS - 1) begin
        walk_done_r <= 1'b1;
      end
    end
  end

  assign o_walk_done = walk_done_r;

  // the walk and every slot in flight need the clock, a new slot asks for it itself
  assign o_busy = !walk_done_r || p1_slot_r.valid || p2_slot_r.valid || p3_slot_r.valid;

  // slot issue, a register read takes a cycle without an update
  assign o_read_ready = walk_done_r && !i_cnt_valid;
  assign read_take = i_read_valid && o_read_ready;

  always_comb begin
    in_slot = '{valid: 1'b0, update: 1'b0, channel: i_read_channel, counter: i_read_counter};
    in_cnt  = i_cnt;
    if (i_cnt_valid && walk_done_r) begin
      in_slot.valid   = 1'b1;
      in_slot.update  = 1'b1;
      in_slot.channel = i_cnt.channel;
    end else if (read_take) begin
      in_slot.valid = 1'b1;
      in_cnt = '0;
    end
  end

  // A row is written three cycles after it is read, so a slot takes the row from any of the three
  // updates ahead of it that hit the same channel. Matches are registered a cycle early.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_slot_r <= '0;
    end else begin
      p1_slot_r <= in_slot;
    end
    p1_cnt_r <= in_cnt;
    p1_match_r[1] <= p1_slot_r.update && (p1_slot_r.channel == in_slot.channel);
    p1_match_r[2] <= p2_slot_r.update && (p2_slot_r.channel == in_slot.channel);
    p1_match_r[3] <= p3_slot_r.update && (p3_slot_r.channel == in_slot.channel);
  end

  // low halves, with the newest forwarded value
  assign p1_inc = increments(p1_cnt_r);

  always_comb begin
    for (int k = 0; k < ROW_COUNTERS; k++) begin
      if (p1_match_r[1]) begin
        p1_base_lo[k] = p2_sum_lo_r[k];
      end else if (p1_match_r[2]) begin
        p1_base_lo[k] = p3_row_r[k][HALF_W-1:0];
      end else if (p1_match_r[3]) begin
        p1_base_lo[k] = p4_row_r[k][HALF_W-1:0];
      end else begin
        p1_base_lo[k] = ram_row[k][HALF_W-1:0];
      end

      if (p1_match_r[2]) begin
        p1_base_hi[k] = p3_row_r[k][COUNTER_W-1:HALF_W];
      end else if (p1_match_r[3]) begin
        p1_base_hi[k] = p4_row_r[k][COUNTER_W-1:HALF_W];
      end else begin
        p1_base_hi[k] = ram_row[k][COUNTER_W-1:HALF_W];
      end

      p1_sum_lo[k] = {1'b0, p1_base_lo[k]} + {1'b0, p1_inc[k][HALF_W-1:0]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_slot_r <= '0;
    end else begin
      p2_slot_r <= p1_slot_r;
    end
    p2_hi_from_next_r <= p1_match_r[1];
    for (int k = 0; k < ROW_COUNTERS; k++) begin
      p2_sum_lo_r[k]  <= p1_sum_lo[k][HALF_W-1:0];
      p2_carry_r[k]   <= p1_sum_lo[k][HALF_W];
      p2_base_hi_r[k] <= p1_base_hi[k];
      p2_inc_hi_r[k]  <= p1_inc[k][COUNTER_W-1:HALF_W];
    end
  end

  // high halves; the update one cycle ahead has just finished its own
  always_comb begin
    for (int k = 0; k < ROW_COUNTERS; k++) begin
      p2_base_hi[k] = p2_hi_from_next_r ? p3_row_r[k][COUNTER_W-1:HALF_W] : p2_base_hi_r[k];
      p2_row[k] = {p2_base_hi[k] + p2_inc_hi_r[k] + HALF_W'(p2_carry_r[k]), p2_sum_lo_r[k]};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_slot_r <= '0;
    end else begin
      p3_slot_r <= p2_slot_r;
    end
    p3_row_r <= p2_row;
    p4_row_r <= p3_row_r;
  end

  // write back, or clear during the walk
  always_comb begin
    ram_wr_en   = p3_slot_r.update;
    ram_wr_addr = p3_slot_r.channel;
    ram_wr_data = p3_row_r;
    if (!walk_done_r) begin
      ram_wr_en   = 1'b1;
      ram_wr_addr = walk_index_r;
      ram_wr_data = '0;
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(ROW_COUNTERS * COUNTER_W),
      .LANES(1)
  ) u_rows (
      .i_clk     (i_clk),
      .i_wr_en   (ram_wr_en),
      .i_wr_addr (ram_wr_addr),
      .i_wr_data (ram_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (in_slot.valid),
      .i_rd_addr (in_slot.channel),
      .o_rd_data (ram_row)
  );

  assign o_read_done  = p3_slot_r.valid && !p3_slot_r.update;
  assign o_read_value = p3_row_r[p3_slot_r.counter];

`ifndef SYNTHESIS
  property p_no_update_during_walk;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_cnt_valid && !walk_done_r);
  endproperty
  a_no_update_during_walk :
  assert property (p_no_update_during_walk);

  property p_read_held_until_taken;
    @(posedge i_clk) disable iff (!i_rst_n) (i_read_valid && !o_read_ready) |=> i_read_valid;
  endproperty
  a_read_held_until_taken :
  assert property (p_read_held_until_taken);

  property p_read_done_in_three;
    @(posedge i_clk) disable iff (!i_rst_n) read_take |-> ##3 o_read_done;
  endproperty
  a_read_done_in_three :
  assert property (p_read_done_in_three);
`endif

endmodule
