module dfh_buf
  import dfh_pkg::*;
  import dfh_buf_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // first-cell offer to the channel pipeline
    output logic              o_cell_valid,
    output logic [CELL_W-1:0] o_cell,
    input  logic              i_cell_take,

    // hold entries in decision order
    input logic        i_hold_valid,
    input hold_entry_t i_hold,

    // hold rows from the port fifos
    input  logic [NUM_PORTS-1:0]            i_port_valid,
    output logic [NUM_PORTS-1:0]            o_port_ready,
    input  logic [NUM_PORTS-1:0][TAG_W-1:0] i_port_tag,
    input  logic [NUM_PORTS-1:0][ROW_W-1:0] i_port_data,
    input  logic [NUM_PORTS-1:0]            i_port_last,

    // written query
    input  logic [CELL_W-1:0] i_written_cell,
    output logic              o_written,

    // dequeue requests in pop order
    input  logic              i_deq_valid,
    output logic              o_deq_ready,
    input  logic [CELL_W-1:0] i_deq_cell,
    input  logic              i_deq_discard,

    // release rows to dfh_out
    output logic                      o_rel_valid,
    input  logic                      i_rel_ready,
    output logic         [CELL_W-1:0] o_rel_cell,
    output item_header_t              o_rel_header,
    output logic         [ ROW_W-1:0] o_rel_data,
    output logic                      o_rel_last,

    // freed cells, one report per packet
    output logic       o_free_valid,
    output cell_free_t o_free,

    // power manager
    input  logic [NUM_BANKS-1:0]                   i_bank_sleep,
    output logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] o_bank_cells,
    output logic [NUM_BANKS-1:0]                   o_bank_wake_req,
    output logic                                   o_busy
);

  logic init_done;
  logic spare_valid;
  logic [CELL_W-1:0] spare_cell;
  logic spare_take;
  logic cell_free_valid;
  logic [CELL_W-1:0] cell_free;
  logic cell_free_first;
  logic [FREE_COUNT_W-1:0] free_cells;

  logic [NUM_BANKS-1:0] wr_en;
  logic [NUM_BANKS-1:0][BANK_ADDR_W-1:0] wr_addr;
  logic [NUM_BANKS-1:0][LANES-1:0] wr_lanes;
  logic [NUM_BANKS-1:0][ROW_W-1:0] wr_data;
  logic [NUM_BANKS-1:0] rd_en;
  logic [BANK_ADDR_W-1:0] rd_addr;
  logic [NUM_BANKS-1:0][ROW_W-1:0] rd_data;

  logic link_wr_en;
  logic [CELL_W-1:0] link_wr_cell;
  logic [CELL_W-1:0] link_wr_next;
  logic link_rd_en;
  logic [CELL_W-1:0] link_rd_cell;
  logic [CELL_W-1:0] link_rd_next;

  logic written_set;
  logic [CELL_W-1:0] written_set_cell;

  logic alloc_busy;
  logic enq_busy;
  logic deq_busy;

  dfh_buf_alloc u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (init_done),
      .o_cell_valid   (o_cell_valid),
      .o_cell         (o_cell),
      .i_cell_take    (i_cell_take),
      .o_spare_valid  (spare_valid),
      .o_spare_cell   (spare_cell),
      .i_spare_take   (spare_take),
      .i_free_valid   (cell_free_valid),
      .i_free_cell    (cell_free),
      .i_bank_sleep   (i_bank_sleep),
      .o_bank_cells   (o_bank_cells),
      .o_bank_wake_req(o_bank_wake_req),
      .o_free_cells   (free_cells),
      .o_busy         (alloc_busy)
  );

  dfh_buf_enq u_enq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (init_done),
      .i_hold_valid   (i_hold_valid),
      .i_hold         (i_hold),
      .i_port_valid   (i_port_valid),
      .o_port_ready   (o_port_ready),
      .i_port_tag     (i_port_tag),
      .i_port_data    (i_port_data),
      .i_port_last    (i_port_last),
      .i_spare_valid  (spare_valid),
      .i_spare_cell   (spare_cell),
      .o_spare_take   (spare_take),
      .o_wr_en        (wr_en),
      .o_wr_addr      (wr_addr),
      .o_wr_lanes     (wr_lanes),
      .o_wr_data      (wr_data),
      .o_link_wr_en   (link_wr_en),
      .o_link_wr_cell (link_wr_cell),
      .o_link_wr_next (link_wr_next),
      .o_written_valid(written_set),
      .o_written_cell (written_set_cell),
      .o_busy         (enq_busy)
  );

  dfh_buf_deq u_deq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_enable         (init_done),
      .i_hold_valid     (i_hold_valid),
      .i_hold           (i_hold),
      .i_deq_valid      (i_deq_valid),
      .o_deq_ready      (o_deq_ready),
      .i_deq_cell       (i_deq_cell),
      .i_deq_discard    (i_deq_discard),
      .o_rel_valid      (o_rel_valid),
      .i_rel_ready      (i_rel_ready),
      .o_rel_cell       (o_rel_cell),
      .o_rel_header     (o_rel_header),
      .o_rel_data       (o_rel_data),
      .o_rel_last       (o_rel_last),
      .o_free_valid     (o_free_valid),
      .o_free           (o_free),
      .o_link_rd_en     (link_rd_en),
      .o_link_rd_cell   (link_rd_cell),
      .i_link_rd_next   (link_rd_next),
      .o_rd_en          (rd_en),
      .o_rd_addr        (rd_addr),
      .i_rd_data        (rd_data),
      .o_cell_free_valid(cell_free_valid),
      .o_cell_free      (cell_free),
      .o_cell_free_first(cell_free_first),
      .o_busy           (deq_busy)
  );

  // banks, 1,024 cells of four rows each
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    dfh_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(ROW_W),
        .LANES(LANES)
    ) u_ram (
        .i_clk     (i_clk),
        .i_wr_en   (wr_en[bank]),
        .i_wr_addr (wr_addr[bank]),
        .i_wr_data (wr_data[bank]),
        .i_wr_lanes(wr_lanes[bank]),
        .i_rd_en   (rd_en[bank]),
        .i_rd_addr (rd_addr),
        .o_rd_data (rd_data[bank])
    );
  end

  // cell chain
  dfh_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(CELL_W)
  ) u_link (
      .i_clk     (i_clk),
      .i_wr_en   (link_wr_en),
      .i_wr_addr (link_wr_cell),
      .i_wr_data (link_wr_next),
      .i_wr_lanes(1'b1),
      .i_rd_en   (link_rd_en),
      .i_rd_addr (link_rd_cell),
      .o_rd_data (link_rd_next)
  );

  // written bits, one per first cell
  logic [NUM_CELLS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      written_r <= '0;
    end else begin
      if (written_set) begin
        written_r[written_set_cell] <= 1'b1;
      end
      if (cell_free_valid && cell_free_first) begin
        written_r[cell_free] <= 1'b0;
      end
    end
  end

  // the last row's bank write of this cycle counts, so the release engine sees it a cycle sooner
  assign o_written = written_r[i_written_cell] || (written_set && (written_set_cell == i_written_cell));
  assign o_init_done = init_done;

  // Busy covers every change that needs no input. Cell takes, hold entries, port rows and
  // dequeue requests are requests, which the power manager serves in their own cycle.
  assign o_busy = alloc_busy || enq_busy || deq_busy;

  // taken first cells and used spares, until freed
  logic [FREE_COUNT_W-1:0] held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      held_r <= held_r + FREE_COUNT_W'(o_cell_valid && i_cell_take) + FREE_COUNT_W'(spare_take)
          - FREE_COUNT_W'(cell_free_valid);
    end
  end

`ifndef SYNTHESIS
  property p_cells_add_up;
    @(posedge i_clk) disable iff (!i_rst_n) init_done |->
        (32'(free_cells) + 32'(held_r) + 32'(o_cell_valid) + 32'(spare_valid)) == NUM_CELLS;
  endproperty
  a_cells_add_up :
  assert property (p_cells_add_up);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_cell_take && !i_hold_valid
        && (i_port_valid == '0) && !i_deq_valid) |=> $stable(
        {written_r, held_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_deq_written;
    @(posedge i_clk) disable iff (!i_rst_n) i_deq_valid && o_deq_ready |-> written_r[i_deq_cell];
  endproperty
  a_deq_written :
  assert property (p_deq_written);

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

  property p_quiet_before_init;
    @(posedge i_clk) disable iff (!i_rst_n) !init_done |->
        !o_cell_valid && (o_port_ready == '0) && !o_deq_ready;
  endproperty
  a_quiet_before_init :
  assert property (p_quiet_before_init);

  property p_hold_cells;
    @(posedge i_clk) disable iff (!i_rst_n) i_hold_valid |-> (32'(i_hold.cells) == (32'(stored_rows(
        i_hold.header.payload_len
    )) + 3) / 4);
  endproperty
  a_hold_cells :
  assert property (p_hold_cells);

  property p_hold_length;
    @(posedge i_clk) disable iff (!i_rst_n) i_hold_valid |->
        (i_hold.header.payload_len != '0)
        && (32'(i_hold.header.payload_len) <= MAX_PAYLOAD_BYTES);
  endproperty
  a_hold_length :
  assert property (p_hold_length);

  property p_hold_unwritten;
    @(posedge i_clk) disable iff (!i_rst_n) i_hold_valid |-> !written_r[i_hold.first_cell];
  endproperty
  a_hold_unwritten :
  assert property (p_hold_unwritten);
`endif

endmodule
