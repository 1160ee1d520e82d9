module dfh_buf_enq
  import dfh_pkg::*;
  import dfh_buf_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_enable,

    // hold entries in decision order
    input logic        i_hold_valid,
    // only the fields this side keeps are read from the entry
    /* verilator lint_off UNUSEDSIGNAL */
    input hold_entry_t i_hold,
    /* verilator lint_on UNUSEDSIGNAL */

    // hold rows from the port fifos
    input  logic [NUM_PORTS-1:0]            i_port_valid,
    output logic [NUM_PORTS-1:0]            o_port_ready,
    input  logic [NUM_PORTS-1:0][TAG_W-1:0] i_port_tag,
    input  logic [NUM_PORTS-1:0][ROW_W-1:0] i_port_data,
    input  logic [NUM_PORTS-1:0]            i_port_last,

    // cells after the first
    input  logic              i_spare_valid,
    input  logic [CELL_W-1:0] i_spare_cell,
    output logic              o_spare_take,

    // bank write ports
    output logic [NUM_BANKS-1:0]                  o_wr_en,
    output logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] o_wr_addr,
    output logic [NUM_BANKS-1:0][      LANES-1:0] o_wr_lanes,
    output logic [NUM_BANKS-1:0][      ROW_W-1:0] o_wr_data,

    // cell chain
    output logic              o_link_wr_en,
    output logic [CELL_W-1:0] o_link_wr_cell,
    output logic [CELL_W-1:0] o_link_wr_next,

    // last stored row of a packet has been written
    output logic              o_written_valid,
    output logic [CELL_W-1:0] o_written_cell,

    output logic o_busy
);

  // per-port hold queues
  hold_slot_t slot_in;
  logic [NUM_PORTS-1:0] slot_push;
  logic [NUM_PORTS-1:0] slot_push_ready;
  logic [NUM_PORTS-1:0] slot_valid;
  hold_slot_t [NUM_PORTS-1:0] slot_head;
  logic [NUM_PORTS-1:0] slot_pop;
  // the queues never fill, so their occupancy is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0][$clog2(HOLD_QUEUE_DEPTH+1)-1:0] slot_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_PORTS-1:0] slot_busy;

  always_comb begin
    slot_in.tag        = i_hold.tag;
    slot_in.first_cell = i_hold.first_cell;
    slot_in.in_rows    = input_rows(i_hold.header.payload_len);
    slot_in.extra_row  = !has_tail(i_hold.header.payload_len[5:0]);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_queue
    assign slot_push[port] = i_hold_valid && (i_hold.port == PORT_W'(port));

    dfh_buf_fifo #(
        .WIDTH($bits(hold_slot_t)),
        .DEPTH(HOLD_QUEUE_DEPTH)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(slot_push[port]),
        .o_push_ready(slot_push_ready[port]),
        .i_push_data (slot_in),
        .o_pop_valid (slot_valid[port]),
        .i_pop_ready (slot_pop[port]),
        .o_pop_data  (slot_head[port]),
        .o_count     (slot_count[port]),
        .o_busy      (slot_busy[port])
    );
  end

  // header write, one cycle after its entry
  logic header_valid_r;
  logic [CELL_W-1:0] header_cell_r;
  item_header_t header_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_valid_r <= 1'b0;
    end else begin
      header_valid_r <= i_hold_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_hold_valid) begin
      header_cell_r <= i_hold.first_cell;
      header_r      <= i_hold.header;
    end
  end

  // packet in progress
  logic busy_r;
  logic tail_row_r;
  logic [PORT_W-1:0] port_r;
  logic [PORT_W-1:0] rr_ptr_r;
  logic [CELL_W-1:0] cell_r;
  logic [CELL_W-1:0] first_cell_r;
  logic [PACKET_ROWS_W-1:0] row_r;
  logic [PACKET_ROWS_W-1:0] in_left_r;
  logic extra_row_r;
  logic [TAG_W-1:0] tag_r;
  logic [LANE_W-1:0] carry_r;

  // write skid
  row_write_t [WRITE_SKID_DEPTH-1:0] skid_r;
  logic [$clog2(WRITE_SKID_DEPTH+1)-1:0] skid_count_r;
  logic [$clog2(WRITE_SKID_DEPTH)-1:0] skid_wr_r;
  logic [$clog2(WRITE_SKID_DEPTH)-1:0] skid_rd_r;
  row_write_t skid_head;
  logic skid_room;
  logic skid_pop;

  logic [NUM_PORTS-1:0] start_mask;
  logic start_found;
  logic [PORT_W-1:0] start_port;
  hold_slot_t start_slot;
  logic row_needs_cell;
  logic cell_ok;
  logic beat;
  logic start;
  logic tail_write;
  logic write;
  logic [PORT_W-1:0] beat_port;
  logic [ROW_W-1:0] beat_data;
  logic beat_last;
  logic [CELL_W-1:0] write_cell;
  row_write_t write_row;

  assign skid_room  = (skid_count_r != ($clog2(WRITE_SKID_DEPTH + 1))'(WRITE_SKID_DEPTH));
  assign start_mask = i_port_valid & slot_valid;

  always_comb begin
    logic [PORT_W-1:0] port;
    start_found = 1'b0;
    start_port  = '0;
    for (int step = NUM_PORTS - 1; step >= 0; step--) begin
      port = rr_ptr_r + PORT_W'(step);
      if (start_mask[port]) begin
        start_found = 1'b1;
        start_port  = port;
      end
    end
  end

  assign start_slot = slot_head[start_port];
  assign row_needs_cell = (row_r[ROW_IN_CELL_W-1:0] == '0) && (row_r != '0);
  assign cell_ok = !row_needs_cell || i_spare_valid;

  // ready goes to the port in progress, or to the round-robin winner between packets
  always_comb begin
    o_port_ready = '0;
    if (i_enable && skid_room && !tail_row_r) begin
      if (busy_r) begin
        o_port_ready[port_r] = cell_ok;
      end else if (start_found) begin
        o_port_ready[start_port] = 1'b1;
      end
    end
  end

  assign beat_port = busy_r ? port_r : start_port;
  assign beat = |(o_port_ready & i_port_valid);
  assign start = beat && !busy_r;
  assign beat_data = i_port_data[beat_port];
  assign beat_last = i_port_last[beat_port];
  assign tail_write = tail_row_r && skid_room && cell_ok;
  assign write = beat || tail_write;
  assign o_spare_take = write && !start && row_needs_cell;
  assign write_cell = start ? start_slot.first_cell : (row_needs_cell ? i_spare_cell : cell_r);

  always_comb begin
    slot_pop = '0;
    slot_pop[start_port] = start;
  end

  // stored row k holds payload bytes 64k-32 to 64k+31, so each beat is split across two rows
  always_comb begin
    write_row.bank = write_cell[CELL_W-1-:BANK_W];
    write_row.addr = {write_cell[CELL_IN_BANK_W-1:0], (start ? 2'd0 : row_r[ROW_IN_CELL_W-1:0])};
    write_row.first_cell = start ? start_slot.first_cell : first_cell_r;
    if (tail_row_r) begin
      write_row.lanes = 2'b11;
      write_row.data  = {{LANE_W{1'b0}}, carry_r};
      write_row.last  = 1'b1;
    end else if (start) begin
      write_row.lanes = 2'b10;
      write_row.data  = {beat_data[LANE_W-1:0], {LANE_W{1'b0}}};
      write_row.last  = beat_last && !start_slot.extra_row;
    end else begin
      write_row.lanes = 2'b11;
      write_row.data  = {beat_data[LANE_W-1:0], carry_r};
      write_row.last  = beat_last && !extra_row_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      tail_row_r  <= 1'b0;
      rr_ptr_r    <= '0;
      port_r      <= '0;
      row_r       <= '0;
      extra_row_r <= 1'b0;
      in_left_r   <= '0;
    end else begin
      if (start) begin
        rr_ptr_r    <= start_port + 1'b1;
        port_r      <= start_port;
        extra_row_r <= start_slot.extra_row;
        in_left_r   <= start_slot.in_rows - 1'b1;
      end else if (beat) begin
        in_left_r <= in_left_r - 1'b1;
      end
      if (write) begin
        row_r <= (start ? PACKET_ROWS_W'(0) : row_r) + 1'b1;
      end
      if (tail_write) begin
        tail_row_r <= 1'b0;
      end else if (beat) begin
        busy_r     <= !beat_last;
        tail_row_r <= beat_last && (start ? start_slot.extra_row : extra_row_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      cell_r <= write_cell;
    end
    if (beat) begin
      carry_r <= beat_data[ROW_W-1:LANE_W];
    end
    if (start) begin
      first_cell_r <= start_slot.first_cell;
      tag_r        <= start_slot.tag;
    end
  end

  // new cells are chained as they are taken
  logic link_valid_r;
  logic [CELL_W-1:0] link_cell_r;
  logic [CELL_W-1:0] link_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_valid_r <= 1'b0;
    end else begin
      link_valid_r <= o_spare_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_spare_take) begin
      link_cell_r <= cell_r;
      link_next_r <= i_spare_cell;
    end
  end

  assign o_link_wr_en = link_valid_r;
  assign o_link_wr_cell = link_cell_r;
  assign o_link_wr_next = link_next_r;

  // a header write goes first, and a row that meets it on the same bank waits in the skid.
  // the port streams stall while the skid is full, so neither write is lost
  assign skid_head = skid_r[skid_rd_r];
  assign skid_pop = (skid_count_r != '0)
      && !(header_valid_r && (header_cell_r[CELL_W-1-:BANK_W] == skid_head.bank));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_count_r <= '0;
      skid_wr_r    <= '0;
      skid_rd_r    <= '0;
    end else begin
      skid_count_r <= skid_count_r + ($clog2(
          WRITE_SKID_DEPTH + 1
      ))'(write) - ($clog2(
          WRITE_SKID_DEPTH + 1
      ))'(skid_pop);
      skid_wr_r <= skid_wr_r + ($clog2(WRITE_SKID_DEPTH))'(write);
      skid_rd_r <= skid_rd_r + ($clog2(WRITE_SKID_DEPTH))'(skid_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) begin
      skid_r[skid_wr_r] <= write_row;
    end
  end

  // bank write ports
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      o_wr_en[bank]    = 1'b0;
      o_wr_addr[bank]  = skid_head.addr;
      o_wr_lanes[bank] = skid_head.lanes;
      o_wr_data[bank]  = skid_head.data;
      if (header_valid_r && (header_cell_r[CELL_W-1-:BANK_W] == BANK_W'(bank))) begin
        o_wr_en[bank]    = 1'b1;
        o_wr_addr[bank]  = {header_cell_r[CELL_IN_BANK_W-1:0], 2'd0};
        o_wr_lanes[bank] = 2'b01;
        o_wr_data[bank]  = {{LANE_W{1'b0}}, (LANE_W)'(header_r)};
      end else if (skid_pop && (skid_head.bank == BANK_W'(bank))) begin
        o_wr_en[bank] = 1'b1;
      end
    end
  end

  assign o_written_valid = skid_pop && skid_head.last;
  assign o_written_cell = skid_head.first_cell;

  // a packet waiting for its next port row changes nothing until the row arrives
  assign o_busy = (slot_busy != '0) || header_valid_r || tail_row_r || (skid_count_r != '0) ||
      link_valid_r;

`ifndef SYNTHESIS
  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) &(slot_push_ready | ~slot_push);
  endproperty
  a_queue_room :
  assert property (p_queue_room);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_hold_valid && (i_port_valid == '0))
        |=> $stable(
        {busy_r, tail_row_r, port_r, rr_ptr_r, row_r, in_left_r, extra_row_r, skid_count_r}
    ) && $stable(
        {skid_wr_r, skid_rd_r, header_valid_r, link_valid_r, cell_r, carry_r, first_cell_r, tag_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_one_ready;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_port_ready
    );
  endproperty
  a_one_ready :
  assert property (p_one_ready);

  property p_start_tag;
    @(posedge i_clk) disable iff (!i_rst_n) start |-> (i_port_tag[start_port] == start_slot.tag);
  endproperty
  a_start_tag :
  assert property (p_start_tag);

  property p_row_tag;
    @(posedge i_clk) disable iff (!i_rst_n) (beat && busy_r) |-> (i_port_tag[port_r] == tag_r);
  endproperty
  a_row_tag :
  assert property (p_row_tag);

  property p_start_last;
    @(posedge i_clk) disable iff (!i_rst_n) start |-> (beat_last == (start_slot.in_rows == 1));
  endproperty
  a_start_last :
  assert property (p_start_last);

  property p_row_last;
    @(posedge i_clk) disable iff (!i_rst_n) (beat && busy_r) |-> (beat_last == (in_left_r == 1));
  endproperty
  a_row_last :
  assert property (p_row_last);

  // upstream takes cells only with a margin, so a row never waits for one
  property p_cell_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
        ((busy_r && i_port_valid[port_r]) || tail_row_r) && row_needs_cell |-> i_spare_valid;
  endproperty
  a_cell_ready :
  assert property (p_cell_ready);
`endif

endmodule
