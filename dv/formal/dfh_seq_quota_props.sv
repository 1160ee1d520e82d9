module dfh_seq_quota_props
  import dfh_pkg::*;
(
    input logic                    i_clk,
    input logic                    i_rst_n,
    input logic                    i_rd_valid,
    input logic [   CHANNEL_W-1:0] i_rd_channel,
    input logic [CELL_COUNT_W-1:0] i_freed_cells,
    input logic                    i_cell_take,
    input logic [   CHANNEL_W-1:0] i_channel,
    input logic [       LEN_W-1:0] i_payload_len,
    input logic [            13:0] i_quota_cells
);

  logic                    rd_valid_r;
  logic [   CHANNEL_W-1:0] rd_channel_r;
  logic [CELL_COUNT_W-1:0] reserved_r   [NUM_CHANNELS];
  logic [CELL_COUNT_W-1:0] freed_r      [NUM_CHANNELS];
  logic [CELL_COUNT_W-1:0] need;
  logic [CELL_COUNT_W-1:0] held_after;

  // cells of one held packet, item header included
  assign need = CELL_COUNT_W'((int'(i_payload_len) + ITEM_HEADER_BYTES + CELL_BYTES - 1) /
                              CELL_BYTES);

  // The freed count of a channel is the one dfh_gap returned on the last read of that channel.
  // It can trail the true count but never lead it, so the held figure below is never too low.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        reserved_r[channel] <= '0;
        freed_r[channel]    <= '0;
      end
    end else begin
      rd_valid_r <= i_rd_valid;
      if (rd_valid_r) begin
        freed_r[rd_channel_r] <= i_freed_cells;
      end
      if (i_cell_take) begin
        reserved_r[i_channel] <= reserved_r[i_channel] + need;
      end
    end
    rd_channel_r <= i_rd_channel;
  end

  // every reservation leaves its channel within the quota of the decision
  assign held_after = reserved_r[i_channel] + need - freed_r[i_channel];

  a_quota_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_cell_take || (held_after <= CELL_COUNT_W'(i_quota_cells)));

endmodule
