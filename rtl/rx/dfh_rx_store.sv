module dfh_rx_store
  import dfh_pkg::*;
  import dfh_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_chunk_valid,
    input chunk_t i_chunk,

    // free pointer of the read side
    input logic [ROW_PTR_W-1:0] i_free_ptr,

    // per-frame results, cleared once sampled
    input  logic                     i_frame_done,
    output logic                     o_frame_wrote,
    output logic [RX_ROW_ADDR_W-1:0] o_frame_first_row,
    output logic                     o_room_fail,
    output logic [        ROW_W-1:0] o_first_row_data,

    input logic                     i_rewind,
    input logic [RX_ROW_ADDR_W-1:0] i_rewind_row,

    output logic                     o_wr_en,
    output logic [RX_ROW_ADDR_W-1:0] o_wr_addr,
    output logic [        ROW_W-1:0] o_wr_data,
    output logic [    ROW_PTR_W-1:0] o_wr_ptr
);

  logic [   MAC_DATA_W-1:0] row_r             [QUARTERS];
  logic [   MAC_DATA_W-1:0] row_nxt           [QUARTERS];
  logic [    ROW_PTR_W-1:0] wr_ptr_r;
  logic                     write_ok_r;
  logic                     pending_r;
  logic [   MAC_DATA_W-1:0] pending_data_r;
  logic                     frame_wrote_r;
  logic [RX_ROW_ADDR_W-1:0] frame_first_row_r;
  logic                     room_fail_r;
  logic [        ROW_W-1:0] first_row_data_r;

  // room for the whole frame is checked at its first chunk
  logic                     first_chunk;
  logic [    ROW_PTR_W-1:0] used_rows;
  logic                     room_ok;
  logic                     write_ok;
  logic [              1:0] regular_quarter;
  logic [              1:0] flush_quarter;
  logic                     write_now;
  logic                     write_pending;
  logic                     first_row;
  logic [        ROW_W-1:0] write_data;
  logic [RX_ROW_ADDR_W-1:0] rewind_rows;

  assign rewind_rows = wr_ptr_r[RX_ROW_ADDR_W-1:0] - i_rewind_row;

  always_comb begin
    first_chunk = i_chunk_valid && (i_chunk.regular_valid ? (i_chunk.regular_index == '0)
        : (i_chunk.flush_index == '0));
    used_rows = wr_ptr_r - i_free_ptr;
    room_ok = ({1'b0, i_chunk.rows} <= (ROW_PTR_W'(RX_FIFO_ROWS) - used_rows));
    write_ok = first_chunk ? room_ok : write_ok_r;
    regular_quarter = i_chunk.regular_index[1:0];
    flush_quarter = i_chunk.flush_index[1:0];

    row_nxt = row_r;
    write_now = 1'b0;
    write_pending = 1'b0;
    first_row = 1'b0;
    if (i_chunk_valid && i_chunk.regular_valid) begin
      row_nxt[regular_quarter] = i_chunk.regular_data;
      write_now = (regular_quarter == 2'd3) || (i_chunk.regular_index == i_chunk.last_chunk)
          || i_chunk.last;
      first_row = (i_chunk.regular_index[CHUNK_INDEX_W-1:2] == '0);
      if (i_chunk.flush_valid) begin
        if (regular_quarter == 2'd3) begin
          write_pending = 1'b1;
        end else begin
          row_nxt[flush_quarter] = i_chunk.flush_data;
        end
      end
    end else if (i_chunk_valid && i_chunk.flush_valid) begin
      row_nxt[flush_quarter] = i_chunk.flush_data;
      write_now = 1'b1;
      first_row = (i_chunk.flush_index[CHUNK_INDEX_W-1:2] == '0);
    end
    write_now = write_now && write_ok;
    write_pending = write_pending && write_ok;
    for (int q = 0; q < QUARTERS; q++) begin
      write_data[MAC_DATA_W*q+:MAC_DATA_W] = row_nxt[q];
    end
  end

  // the flush row of a straddling last beat goes out next cycle, when no chunk can arrive
  always_comb begin
    o_wr_en   = write_now || pending_r;
    o_wr_addr = wr_ptr_r[RX_ROW_ADDR_W-1:0];
    o_wr_data = write_now ? write_data : {{(ROW_W - MAC_DATA_W) {1'b0}}, pending_data_r};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r      <= '0;
      write_ok_r    <= 1'b0;
      pending_r     <= 1'b0;
      frame_wrote_r <= 1'b0;
      room_fail_r   <= 1'b0;
    end else begin
      pending_r <= write_pending;

      // a verdict comes five cycles after the last beat, before the next frame can reach its
      // first chunk, so the rewind never takes back rows of a later frame
      if (i_rewind) begin
        wr_ptr_r <= wr_ptr_r - {1'b0, rewind_rows};
      end else if (o_wr_en) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (first_chunk) begin
        write_ok_r  <= room_ok;
        room_fail_r <= !room_ok;
      end else if (i_frame_done) begin
        room_fail_r <= 1'b0;
      end
      if (write_now && first_row) begin
        frame_wrote_r <= 1'b1;
      end else if (i_frame_done) begin
        frame_wrote_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_chunk_valid) begin
      row_r <= row_nxt;
    end
    if (write_pending) begin
      pending_data_r <= i_chunk.flush_data;
    end
    if (write_now && first_row) begin
      frame_first_row_r <= wr_ptr_r[RX_ROW_ADDR_W-1:0];
      first_row_data_r  <= write_data;
    end
  end

  assign o_frame_wrote     = frame_wrote_r;
  assign o_frame_first_row = frame_first_row_r;
  assign o_room_fail       = room_fail_r;
  assign o_first_row_data  = first_row_data_r;
  assign o_wr_ptr          = wr_ptr_r;

`ifndef SYNTHESIS
  property p_no_write_collision;
    @(posedge i_clk) disable iff (!i_rst_n) !(write_now && pending_r);
  endproperty
  a_no_write_collision :
  assert property (p_no_write_collision);

  property p_rewind_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_rewind |-> !o_wr_en && !i_chunk_valid;
  endproperty
  a_rewind_alone :
  assert property (p_rewind_alone);

  property p_rows_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) (wr_ptr_r - i_free_ptr) <= ROW_PTR_W'(RX_FIFO_ROWS);
  endproperty
  a_rows_in_range :
  assert property (p_rows_in_range);

  property p_frame_done_clean;
    @(posedge i_clk) disable iff (!i_rst_n) i_frame_done |-> !first_chunk;
  endproperty
  a_frame_done_clean :
  assert property (p_frame_done_clean);
`endif

endmodule
