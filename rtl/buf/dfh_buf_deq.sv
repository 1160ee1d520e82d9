module dfh_buf_deq
  import dfh_pkg::*;
  import dfh_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // packet lengths are kept per first cell from the hold entry
    input logic        i_hold_valid,
    // only the fields this side keeps are read from the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input hold_entry_t i_hold,
    /* verilator lint_on UNUSEDSIGNAL */

    // dequeue requests
    input  logic              i_deq_valid,
    output logic              o_deq_ready,
    input  logic [CELL_W-1:0] i_deq_cell,
    input  logic              i_deq_discard,

    // release rows
    output logic                      o_rel_valid,
    input  logic                      i_rel_ready,
    output logic         [CELL_W-1:0] o_rel_cell,
    output item_header_t              o_rel_header,
    output logic         [ ROW_W-1:0] o_rel_data,
    output logic                      o_rel_last,

    // one report per packet
    output logic       o_free_valid,
    output cell_free_t o_free,

    // cell chain
    output logic              o_link_rd_en,
    output logic [CELL_W-1:0] o_link_rd_cell,
    input  logic [CELL_W-1:0] i_link_rd_next,

    // bank read ports
    output logic [  NUM_BANKS-1:0]            o_rd_en,
    output logic [BANK_ADDR_W-1:0]            o_rd_addr,
    input  logic [  NUM_BANKS-1:0][ROW_W-1:0] i_rd_data,

    // cells going back to the free lists
    output logic              o_cell_free_valid,
    output logic [CELL_W-1:0] o_cell_free,
    output logic              o_cell_free_first,

    output logic o_busy
);

  // packet lengths
  packet_info_t info_in;
  packet_info_t info_out;
  logic accept;

  always_comb begin
    info_in.rows    = stored_rows(i_hold.header.payload_len);
    info_in.tail    = has_tail(i_hold.header.payload_len[5:0]);
    info_in.channel = i_hold.header.channel;
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH($bits(packet_info_t))
  ) u_info (
      .i_clk     (i_clk),
      .i_wr_en   (i_hold_valid),
      .i_wr_addr (i_hold.first_cell),
      .i_wr_data (info_in),
      .i_wr_lanes(1'b1),
      .i_rd_en   (accept),
      .i_rd_addr (i_deq_cell),
      .o_rd_data (info_out)
  );

  // the info ram holds its output until the next accept, so a waiting request keeps its length
  logic q_valid_r;
  logic [CELL_W-1:0] q_cell_r;
  logic q_discard_r;
  logic q_load;

  assign o_deq_ready = i_enable && (!q_valid_r || q_load);
  assign accept = i_deq_valid && o_deq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      q_valid_r   <= 1'b0;
      q_discard_r <= 1'b0;
    end else if (accept) begin
      q_valid_r   <= 1'b1;
      q_discard_r <= i_deq_discard;
    end else if (q_load) begin
      q_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      q_cell_r <= i_deq_cell;
    end
  end

  // packet being read or discarded
  logic cur_valid_r;
  logic cur_discard_r;
  logic [CELL_W-1:0] cur_first_r;
  logic [CELL_W-1:0] cur_cell_r;
  logic cur_from_link_r;
  logic [PACKET_ROWS_W-1:0] cur_row_r;
  logic [PACKET_ROWS_W-1:0] cur_rows_r;
  logic cur_tail_r;
  logic [CHANNEL_W-1:0] cur_channel_r;
  logic [CELL_W-1:0] next_cell_r;
  logic link_pending_r;

  logic [CELL_W-1:0] cell_now;
  logic [PACKET_ROWS_W:0] row_plus_one;
  logic [PACKET_ROWS_W:0] cell_base;
  logic [PACKET_ROWS_W:0] cell_next_row;
  logic last_row;
  logic more_cells;
  logic cell_done;
  logic [1:0] emit;
  logic room;
  logic read;
  logic discard;
  logic cur_done;

  // release pipeline
  logic m1_valid_r;
  logic [BANK_W-1:0] m1_bank_r;
  logic m1_first_r;
  logic m1_last_r;
  logic m1_tail_r;
  logic [CELL_W-1:0] m1_cell_r;
  logic [1:0] m1_emit_r;
  logic m2_valid_r;
  logic m2_first_r;
  logic m2_last_r;
  logic m2_tail_r;
  logic [CELL_W-1:0] m2_cell_r;
  logic [1:0] m2_emit_r;
  logic [ROW_W-1:0] m2_data_r;
  logic [REL_COUNT_W-1:0] rel_count_r;

  assign cell_now = cur_from_link_r ? i_link_rd_next : cur_cell_r;
  assign row_plus_one = {1'b0, cur_row_r} + 1'b1;
  assign cell_base = {1'b0, cur_row_r[PACKET_ROWS_W-1:ROW_IN_CELL_W], 2'b00};
  assign cell_next_row = cell_base + (PACKET_ROWS_W + 1)'(CELL_ROWS);
  assign more_cells = (cell_next_row < {1'b0, cur_rows_r});
  assign last_row = (row_plus_one == {1'b0, cur_rows_r});
  assign cell_done = (cur_row_r[ROW_IN_CELL_W-1:0] == 2'd3) || last_row;
  assign emit = 2'((cur_row_r != '0)) + 2'(last_row && cur_tail_r);

  // a read needs room for its rows in the release fifo, counting the reads still in flight
  assign room = ((REL_COUNT_W + 1)'(rel_count_r) + (REL_COUNT_W + 1)'(m1_emit_r)
      + (REL_COUNT_W + 1)'(m2_emit_r) + (REL_COUNT_W + 1)'(emit))
      <= (REL_COUNT_W + 1)'(REL_FIFO_DEPTH);

  assign read = cur_valid_r && !cur_discard_r && room;
  assign discard = cur_valid_r && cur_discard_r;
  assign cur_done = (read && last_row) || (discard && !more_cells);
  assign q_load = q_valid_r && (!cur_valid_r || cur_done);

  always_comb begin
    o_rd_en = '0;
    o_rd_en[cell_now[CELL_W-1-:BANK_W]] = read;
  end
  assign o_rd_addr = {cell_now[CELL_IN_BANK_W-1:0], cur_row_r[ROW_IN_CELL_W-1:0]};

  // the next cell is looked up at the first row of each cell, and every cycle of a discard
  assign o_link_rd_en = more_cells && (discard || (read && (cur_row_r[ROW_IN_CELL_W-1:0] == 2'd0)));
  assign o_link_rd_cell = cell_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_valid_r     <= 1'b0;
      cur_discard_r   <= 1'b0;
      cur_from_link_r <= 1'b0;
      cur_row_r       <= '0;
      cur_rows_r      <= '0;
      cur_tail_r      <= 1'b0;
      link_pending_r  <= 1'b0;
    end else begin
      link_pending_r <= o_link_rd_en;
      if (q_load) begin
        cur_valid_r     <= 1'b1;
        cur_discard_r   <= q_discard_r;
        cur_from_link_r <= 1'b0;
        cur_row_r       <= '0;
        cur_rows_r      <= info_out.rows;
        cur_tail_r      <= info_out.tail;
      end else if (cur_done) begin
        cur_valid_r <= 1'b0;
      end else if (discard) begin
        cur_from_link_r <= 1'b1;
        cur_row_r       <= cell_next_row[PACKET_ROWS_W-1:0];
      end else if (read) begin
        cur_row_r <= row_plus_one[PACKET_ROWS_W-1:0];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (link_pending_r) begin
      next_cell_r <= i_link_rd_next;
    end
    if (q_load) begin
      cur_first_r   <= q_cell_r;
      cur_cell_r    <= q_cell_r;
      cur_channel_r <= info_out.channel;
    end else if (read) begin
      if (cur_row_r[ROW_IN_CELL_W-1:0] == 2'd3) begin
        cur_cell_r <= link_pending_r ? i_link_rd_next : next_cell_r;
      end else begin
        cur_cell_r <= cell_now;
      end
    end
  end

  // freed cells and the packet report
  logic [PACKET_ROWS_W:0] rows_rounded;
  logic [PACKET_CELLS_W-1:0] packet_cells;
  logic free_valid_r;
  logic [CELL_W-1:0] free_cell_r;
  logic free_first_r;
  logic report_valid_r;
  cell_free_t report_r;

  assign rows_rounded = {1'b0, cur_rows_r} + (PACKET_ROWS_W + 1)'(CELL_ROWS - 1);
  assign packet_cells = PACKET_CELLS_W'(rows_rounded >> ROW_IN_CELL_W);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_valid_r   <= 1'b0;
      report_valid_r <= 1'b0;
    end else begin
      free_valid_r   <= discard || (read && cell_done);
      report_valid_r <= cur_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (discard || (read && cell_done)) begin
      free_cell_r  <= cell_now;
      free_first_r <= (cur_row_r[PACKET_ROWS_W-1:ROW_IN_CELL_W] == '0);
    end
    if (cur_done) begin
      report_r.channel <= cur_channel_r;
      report_r.cells   <= packet_cells;
    end
  end

  assign o_cell_free_valid = free_valid_r;
  assign o_cell_free = free_cell_r;
  assign o_cell_free_first = free_first_r;
  assign o_free_valid = report_valid_r;
  assign o_free = report_r;

  // read pipeline, data registered once after the bank mux
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      m1_valid_r <= 1'b0;
      m2_valid_r <= 1'b0;
      m1_emit_r  <= '0;
      m2_emit_r  <= '0;
    end else begin
      m1_valid_r <= read;
      m1_emit_r  <= read ? emit : 2'd0;
      m2_valid_r <= m1_valid_r;
      m2_emit_r  <= m1_emit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      m1_bank_r  <= cell_now[CELL_W-1-:BANK_W];
      m1_first_r <= (cur_row_r == '0);
      m1_last_r  <= last_row;
      m1_tail_r  <= cur_tail_r;
      m1_cell_r  <= cur_first_r;
    end
    if (m1_valid_r) begin
      m2_first_r <= m1_first_r;
      m2_last_r  <= m1_last_r;
      m2_tail_r  <= m1_tail_r;
      m2_cell_r  <= m1_cell_r;
      m2_data_r  <= i_rd_data[m1_bank_r];
    end
  end

  // output row j joins the upper half of stored row j and the lower half of row j+1
  item_header_t header_r;
  logic [LANE_W-1:0] upper_r;
  item_header_t header_now;
  rel_row_t joined;
  rel_row_t tail_out;
  logic push_joined;
  logic push_tail;

  assign header_now  = m2_first_r ? item_header_t'(m2_data_r[$bits(item_header_t)-1:0]) : header_r;
  assign push_joined = m2_valid_r && !m2_first_r;
  assign push_tail   = m2_valid_r && m2_last_r && m2_tail_r;

  always_comb begin
    joined.first_cell   = m2_cell_r;
    joined.header       = header_now;
    joined.data         = {m2_data_r[LANE_W-1:0], upper_r};
    joined.last         = m2_last_r && !m2_tail_r;
    tail_out.first_cell = m2_cell_r;
    tail_out.header     = header_now;
    tail_out.data       = {{LANE_W{1'b0}}, m2_data_r[ROW_W-1:LANE_W]};
    tail_out.last       = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (m2_valid_r) begin
      header_r <= header_now;
      upper_r  <= m2_data_r[ROW_W-1:LANE_W];
    end
  end

  // Release fifo, two rows in when a packet ends on a tail. It takes two writes and a read in
  // one cycle, which no ram wrapper offers, so it stays in flops. The row data and the rest of
  // each row are kept in separate tables to keep both at or below the 4096-bit macro limit.
  localparam int REL_PTR_W = $clog2(REL_FIFO_DEPTH);

  logic [ROW_W-1:0] rel_data_r[REL_FIFO_DEPTH];
  rel_info_t rel_info_r[REL_FIFO_DEPTH];
  logic [REL_PTR_W-1:0] rel_wr_r;
  logic [REL_PTR_W-1:0] rel_rd_r;
  logic rel_pop;
  logic [1:0] rel_pushes;

  assign rel_pop = o_rel_valid && i_rel_ready;
  assign rel_pushes = 2'(push_joined) + 2'(push_tail);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_count_r <= '0;
      rel_wr_r    <= '0;
      rel_rd_r    <= '0;
    end else begin
      rel_count_r <= rel_count_r + REL_COUNT_W'(rel_pushes) - REL_COUNT_W'(rel_pop);
      rel_wr_r    <= rel_wr_r + REL_PTR_W'(rel_pushes);
      rel_rd_r    <= rel_rd_r + REL_PTR_W'(rel_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_joined) begin
      rel_data_r[rel_wr_r] <= joined.data;
      rel_info_r[rel_wr_r] <= '{
          first_cell: joined.first_cell,
          header: joined.header,
          last: joined.last
      };
    end
    if (push_tail) begin
      rel_data_r[rel_wr_r+REL_PTR_W'(push_joined)] <= tail_out.data;
      rel_info_r[rel_wr_r+REL_PTR_W'(push_joined)] <= '{
          first_cell: tail_out.first_cell,
          header: tail_out.header,
          last: tail_out.last
      };
    end
  end

  assign o_rel_valid = (rel_count_r != '0);
  assign o_rel_cell = rel_info_r[rel_rd_r].first_cell;
  assign o_rel_header = rel_info_r[rel_rd_r].header;
  assign o_rel_data = rel_data_r[rel_rd_r];
  assign o_rel_last = rel_info_r[rel_rd_r].last;

  // rows waiting for dfh_out count as work, because their pop is not a request of its own
  assign o_busy = q_valid_r || cur_valid_r || link_pending_r || free_valid_r || report_valid_r ||
      m1_valid_r || m2_valid_r || o_rel_valid;

`ifndef SYNTHESIS
  property p_rel_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rel_valid && !i_rel_ready) |=> o_rel_valid
        && $stable(
        o_rel_cell
    ) && $stable(
        o_rel_header
    ) && $stable(
        o_rel_data
    ) && $stable(
        o_rel_last
    );
  endproperty
  a_rel_stable :
  assert property (p_rel_stable);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_hold_valid && !i_deq_valid) |=> $stable(
        {q_valid_r, q_discard_r, q_cell_r, cur_valid_r, cur_discard_r, cur_first_r, cur_cell_r}
    ) && $stable(
        {cur_from_link_r, cur_row_r, cur_rows_r, cur_tail_r, cur_channel_r, link_pending_r}
    ) && $stable(
        {free_valid_r, free_cell_r, free_first_r, report_valid_r, report_r, m1_valid_r, m2_valid_r}
    ) && $stable(
        {m1_emit_r, m2_emit_r, header_r, upper_r, rel_count_r, rel_wr_r, rel_rd_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_rel_room;
    @(posedge i_clk) disable iff (!i_rst_n) rel_count_r <= REL_COUNT_W'(REL_FIFO_DEPTH);
  endproperty
  a_rel_room :
  assert property (p_rel_room);

  property p_emit_matches;
    @(posedge i_clk) disable iff (!i_rst_n) m2_valid_r |-> (rel_pushes == m2_emit_r);
  endproperty
  a_emit_matches :
  assert property (p_emit_matches);

  initial begin
    assert (REL_FIFO_DEPTH * ROW_W <= 4096)
    else $fatal(1, "dfh_buf_deq: the release data table is above the macro limit");
  end

  property p_packet_rows;
    @(posedge i_clk) disable iff (!i_rst_n) q_load |-> (info_out.rows != '0);
  endproperty
  a_packet_rows :
  assert property (p_packet_rows);
`endif

endmodule
