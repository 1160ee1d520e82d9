module dfh_dma_axi
  import dfh_pkg::*;
  import dfh_dma_pkg::*;
#(
    parameter int W_DEPTH = 16,
    parameter int WRITEBACK_WAIT = 255
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic   i_burst_valid,
    output logic   o_burst_pop,
    input  burst_t i_burst,

    input  logic                  i_data_valid,
    output logic                  o_data_pop,
    input  logic [AXI_DATA_W-1:0] i_data,

    input ring_cfg_t [NUM_RINGS-1:0]            i_ring_cfg,
    input logic      [NUM_RINGS-1:0]            i_ring_enabled,
    input logic      [NUM_RINGS-1:0]            i_ring_restart,
    input logic      [NUM_RINGS-1:0]            i_ring_stopped,
    input logic      [NUM_RINGS-1:0][GEN_W-1:0] i_ring_gen,

    output logic [NUM_RINGS-1:0][31:0] o_producer,
    output logic                       o_issue_valid,
    output logic [   RING_W-1:0]       o_issue_ring,
    output logic                       o_retire_valid,
    output logic [   RING_W-1:0]       o_retire_ring,
    output logic                       o_done_valid,
    output logic [   RING_W-1:0]       o_done_ring,
    output logic [  ITEMS_W-1:0]       o_done_records,
    output logic                       o_error_valid,
    output logic [   RING_W-1:0]       o_error_ring,

    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

    output logic o_busy
);

  localparam int PENDING_COUNT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int W_COUNT_W = $clog2(W_DEPTH + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam int WAIT_W = $clog2(WRITEBACK_WAIT + 1);

  // producer write-back requests
  logic [NUM_RINGS-1:0][31:0] producer_r;
  logic [NUM_RINGS-1:0][31:0] written_back_r;
  logic [NUM_RINGS-1:0] writeback_busy_r;
  logic [NUM_RINGS-1:0] writeback_behind_r;
  logic [NUM_RINGS-1:0] writeback_pending;
  logic [NUM_RINGS-1:0] writeback_request;
  logic [NUM_RINGS-1:0][WAIT_W-1:0] writeback_wait_r;
  logic [RING_W-1:0] writeback_rotate_r;
  logic writeback_any;
  logic [RING_W-1:0] writeback_ring;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      writeback_pending[r] = i_ring_enabled[r] && !writeback_busy_r[r] && writeback_behind_r[r];

      // a write-back yields to waiting data bursts for a bounded time, so it costs little bandwidth
      writeback_request[r] = writeback_pending[r]
          && (!i_burst_valid || (32'(writeback_wait_r[r]) == WRITEBACK_WAIT));
    end
  end

  // round robin from the ring after the last one served
  always_comb begin
    writeback_any  = 1'b0;
    writeback_ring = '0;
    for (int k = NUM_RINGS - 1; k >= 0; k--) begin
      if (writeback_request[RING_W'(32'(writeback_rotate_r)+k+1)]) begin
        writeback_any  = 1'b1;
        writeback_ring = RING_W'(32'(writeback_rotate_r) + k + 1);
      end
    end
  end

  // address issue
  logic aw_free;
  logic pending_push;
  logic pending_push_ready;
  logic pending_valid;
  pending_t pending_head;
  pending_t pending_entry;
  logic [PENDING_COUNT_W-1:0] pending_count;
  logic w_push;
  logic w_push_ready;
  w_cmd_t w_entry;
  logic w_valid;
  logic w_pop;
  w_cmd_t w_head;
  logic [W_COUNT_W-1:0] w_count;
  logic burst_live;
  logic can_issue;
  logic issue_writeback;
  logic issue_burst;
  logic discard_burst;
  logic [31:0] slot_mask;
  logic [AXI_ADDR_W-1:0] burst_addr;
  logic [AXI_ADDR_W-1:0] writeback_addr;
  logic awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [7:0] awlen_r;

  assign aw_free = !awvalid_r || i_axi_awready;
  assign can_issue = aw_free && pending_push_ready && w_push_ready;

  // bursts of a disabled, stopped or restarted ring are dropped from staging unwritten
  assign burst_live = i_ring_enabled[i_burst.ring] && !i_ring_stopped[i_burst.ring]
      && (i_ring_gen[i_burst.ring] == i_burst.gen);

  assign issue_writeback = writeback_any && can_issue;
  assign issue_burst = !writeback_any && i_burst_valid && burst_live && can_issue;
  assign discard_burst = !writeback_any && i_burst_valid && !burst_live && w_push_ready;
  assign o_burst_pop = issue_burst || discard_burst;

  assign slot_mask = (32'd1 << (i_ring_cfg[i_burst.ring].size_log2 - 5'(SLOT_SHIFT))) - 32'd1;
  assign burst_addr = i_ring_cfg[i_burst.ring].base
      | (AXI_ADDR_W'(i_burst.slot & slot_mask) << SLOT_SHIFT);
  assign writeback_addr = {
    i_ring_cfg[writeback_ring].writeback[AXI_ADDR_W-1:SLOT_SHIFT], SLOT_SHIFT'(0)
  };

  always_comb begin
    pending_push = issue_writeback || issue_burst;
    w_push = issue_writeback || issue_burst || discard_burst;
    if (issue_writeback) begin
      pending_entry.writeback      = 1'b1;
      pending_entry.ring           = writeback_ring;
      pending_entry.gen            = i_ring_gen[writeback_ring];
      pending_entry.producer_valid = 1'b0;
      pending_entry.producer       = producer_r[writeback_ring];
      pending_entry.records        = '0;
      w_entry.kind                 = W_WRITEBACK;
      w_entry.last_beat            = '0;
      w_entry.value                = producer_r[writeback_ring];
      w_entry.lane                 = i_ring_cfg[writeback_ring].writeback[SLOT_SHIFT-1:2];
    end else begin
      pending_entry.writeback      = 1'b0;
      pending_entry.ring           = i_burst.ring;
      pending_entry.gen            = i_burst.gen;
      pending_entry.producer_valid = i_burst.producer_valid;
      pending_entry.producer       = i_burst.producer;
      pending_entry.records        = i_burst.records;
      w_entry.kind                 = W_DATA;
      w_entry.last_beat            = i_burst.last_beat;
      w_entry.value                = '0;
      w_entry.lane                 = '0;
      if (discard_burst) begin
        w_entry.kind = W_DISCARD;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r          <= 1'b0;
      writeback_rotate_r <= '0;
    end else begin
      if (issue_writeback || issue_burst) begin
        awvalid_r <= 1'b1;
      end else if (i_axi_awready) begin
        awvalid_r <= 1'b0;
      end
      if (issue_writeback) begin
        writeback_rotate_r <= writeback_ring;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue_writeback) begin
      awaddr_r <= writeback_addr;
      awlen_r  <= '0;
    end else if (issue_burst) begin
      awaddr_r <= burst_addr;
      awlen_r  <= 8'(i_burst.last_beat);
    end
  end

  assign o_axi_awvalid = awvalid_r;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = awaddr_r;
  assign o_axi_awlen = awlen_r;
  assign o_axi_awsize = 3'd6;
  assign o_axi_awburst = 2'b01;
  assign o_axi_awcache = 4'b0011;
  assign o_axi_awprot = 3'b000;

  dfh_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(AXI_MAX_OUTSTANDING)
  ) u_pending_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(pending_push),
      .o_push_ready(pending_push_ready),
      .i_push_data (pending_entry),
      .o_pop_valid (pending_valid),
      .i_pop_ready (i_axi_bvalid && o_axi_bready),
      .o_pop_data  (pending_head),
      .o_count     (pending_count)
  );

  dfh_fifo #(
      .WIDTH($bits(w_cmd_t)),
      .DEPTH(W_DEPTH)
  ) u_w_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(w_push),
      .o_push_ready(w_push_ready),
      .i_push_data (w_entry),
      .o_pop_valid (w_valid),
      .i_pop_ready (w_pop),
      .o_pop_data  (w_head),
      .o_count     (w_count)
  );

  // write data, in address order
  logic [BEAT_W-1:0] w_beat_r;
  logic w_free;
  logic w_load;
  logic w_last_beat;
  logic wvalid_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic [AXI_STRB_W-1:0] wstrb_r;
  logic wlast_r;
  logic [AXI_DATA_W-1:0] writeback_data;
  logic [AXI_STRB_W-1:0] writeback_strb;

  assign w_free = !wvalid_r || i_axi_wready;
  assign w_last_beat = (w_beat_r == w_head.last_beat);

  always_comb begin
    w_load = 1'b0;
    o_data_pop = 1'b0;
    w_pop = 1'b0;
    if (w_valid) begin
      case (w_head.kind)
        W_DATA: begin
          w_load = w_free && i_data_valid;
          o_data_pop = w_load;
          w_pop = w_load && w_last_beat;
        end
        W_WRITEBACK: begin
          w_load = w_free;
          w_pop  = w_free;
        end
        default: begin
          o_data_pop = i_data_valid;
          w_pop = i_data_valid && w_last_beat;
        end
      endcase
    end
  end

  always_comb begin
    writeback_data = '0;
    writeback_strb = '0;
    for (int lane = 0; lane < AXI_DATA_W / 32; lane++) begin
      if (w_head.lane == 4'(lane)) begin
        writeback_data[lane*32+:32] = w_head.value;
        writeback_strb[lane*4+:4]   = 4'hF;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_beat_r <= '0;
      wvalid_r <= 1'b0;
    end else begin
      if (w_pop) begin
        w_beat_r <= '0;
      end else if (o_data_pop) begin
        w_beat_r <= w_beat_r + 1'b1;
      end
      if (w_load) begin
        wvalid_r <= 1'b1;
      end else if (i_axi_wready) begin
        wvalid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      if (w_head.kind == W_WRITEBACK) begin
        wdata_r <= writeback_data;
        wstrb_r <= writeback_strb;
        wlast_r <= 1'b1;
      end else begin
        wdata_r <= i_data;
        wstrb_r <= '1;
        wlast_r <= w_last_beat;
      end
    end
  end

  assign o_axi_wvalid = wvalid_r;
  assign o_axi_wdata  = wdata_r;
  assign o_axi_wstrb  = wstrb_r;
  assign o_axi_wlast  = wlast_r;

  // write responses, registered then applied
  logic bready_r;
  logic b_valid_r;
  logic b_okay_r;
  pending_t b_entry_r;
  logic b_live;

  assign o_axi_bready = bready_r;
  assign b_live = (b_entry_r.gen == i_ring_gen[b_entry_r.ring]) && !i_ring_stopped[b_entry_r.ring];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bready_r  <= 1'b0;
      b_valid_r <= 1'b0;
    end else begin
      bready_r  <= 1'b1;
      b_valid_r <= i_axi_bvalid && bready_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_axi_bvalid && bready_r) begin
      b_okay_r  <= (i_axi_bresp == RESP_OKAY);
      b_entry_r <= pending_head;
    end
  end

  assign o_done_valid = b_valid_r && b_okay_r && b_live && !b_entry_r.writeback
      && b_entry_r.producer_valid;
  assign o_done_ring = b_entry_r.ring;
  assign o_done_records = b_entry_r.records;
  assign o_error_valid = b_valid_r && !b_okay_r && b_live;
  assign o_error_ring = b_entry_r.ring;

  // producer and written-back values, with their difference kept in a flop for the busy line
  logic [NUM_RINGS-1:0][31:0] producer_nxt;
  logic [NUM_RINGS-1:0][31:0] written_back_nxt;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      producer_nxt[r] = producer_r[r];
      written_back_nxt[r] = written_back_r[r];
      if (i_ring_restart[r]) begin
        producer_nxt[r] = '0;
        written_back_nxt[r] = '0;
      end else begin
        if (o_done_valid && (o_done_ring == RING_W'(r))) begin
          producer_nxt[r] = b_entry_r.producer;
        end
        if (issue_writeback && (writeback_ring == RING_W'(r))) begin
          written_back_nxt[r] = producer_r[r];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      producer_r         <= '0;
      written_back_r     <= '0;
      writeback_behind_r <= '0;
      writeback_busy_r   <= '0;
      writeback_wait_r   <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        producer_r[r] <= producer_nxt[r];
        written_back_r[r] <= written_back_nxt[r];
        writeback_behind_r[r] <= (producer_nxt[r] != written_back_nxt[r]);
        if (!writeback_pending[r] || (issue_writeback && (writeback_ring == RING_W'(r)))) begin
          writeback_wait_r[r] <= '0;
        end else if (32'(writeback_wait_r[r]) != WRITEBACK_WAIT) begin
          writeback_wait_r[r] <= writeback_wait_r[r] + 1'b1;
        end
        if (issue_writeback && (writeback_ring == RING_W'(r))) begin
          writeback_busy_r[r] <= 1'b1;
        end else if (b_valid_r && b_entry_r.writeback && (b_entry_r.ring == RING_W'(r))) begin
          writeback_busy_r[r] <= 1'b0;
        end
      end
    end
  end

  // a burst waiting for its response counts as work, so the clock runs until it returns
  assign o_busy = awvalid_r || wvalid_r || !bready_r || b_valid_r || pending_valid || w_valid
      || (writeback_pending != '0) || (writeback_wait_r != '0);

  assign o_producer = producer_r;
  assign o_issue_valid = pending_push;
  assign o_issue_ring = pending_entry.ring;
  assign o_retire_valid = b_valid_r;
  assign o_retire_ring = b_entry_r.ring;

`ifndef SYNTHESIS
  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) (i_axi_bvalid && bready_r) |-> pending_valid;
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  property p_single_id;
    @(posedge i_clk) disable iff (!i_rst_n) (i_axi_bvalid && bready_r) |-> (i_axi_bid == '0);
  endproperty
  a_single_id :
  assert property (p_single_id);

  property p_outstanding_limit;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(pending_count) <= AXI_MAX_OUTSTANDING;
  endproperty
  a_outstanding_limit :
  assert property (p_outstanding_limit);

  property p_w_order_room;
    @(posedge i_clk) disable iff (!i_rst_n) w_push |-> (32'(w_count) < W_DEPTH);
  endproperty
  a_w_order_room :
  assert property (p_w_order_room);

  property p_aw_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (awvalid_r && !i_axi_awready) |=> (awvalid_r && $stable(
        awaddr_r
    ) && $stable(
        awlen_r
    ));
  endproperty
  a_aw_stable :
  assert property (p_aw_stable);

  property p_w_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (wvalid_r && !i_axi_wready) |=> (wvalid_r && $stable(
        wdata_r
    ) && $stable(
        wlast_r
    ));
  endproperty
  a_w_stable :
  assert property (p_w_stable);

  property p_page;
    @(posedge i_clk) disable iff (!i_rst_n)
      issue_burst |-> (32'(i_burst.slot[SLOT_SHIFT-1:0]) + 32'(i_burst.last_beat) < PAGE_SLOTS);
  endproperty
  a_page :
  assert property (p_page);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!o_busy && !i_burst_valid && !i_data_valid && !i_axi_bvalid && (i_ring_restart == '0)) |=>
        $stable(
        {awvalid_r, writeback_rotate_r, awaddr_r, awlen_r, pending_count, w_count, w_beat_r}
    ) && $stable(
        {wvalid_r, wdata_r, wlast_r, bready_r, b_valid_r, producer_r, written_back_r}
    ) && $stable(
        {writeback_busy_r, writeback_wait_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
