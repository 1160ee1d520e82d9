module dfh_out
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // delivery-order entries from the channel pipeline
    input  logic       i_dlv_valid,
    input  dlv_entry_t i_dlv,
    output logic       o_dlv_stall,

    // delivered payload from the port fifos
    input  logic [NUM_PORTS-1:0]            i_port_valid,
    output logic [NUM_PORTS-1:0]            o_port_ready,
    input  logic [NUM_PORTS-1:0][TAG_W-1:0] i_port_tag,
    input  logic [NUM_PORTS-1:0][ROW_W-1:0] i_port_data,
    input  logic [NUM_PORTS-1:0]            i_port_last,

    // minimum share per class, in beats out of 256
    input logic [NUM_CLASSES-1:0][7:0] i_class_share,

    // message stream
    output logic                  o_out_tvalid,
    input  logic                  i_out_tready,
    output logic [OUT_DATA_W-1:0] o_out_tdata,
    output logic [OUT_KEEP_W-1:0] o_out_tkeep,
    output logic                  o_out_tlast,

    // messages for the host rings
    output logic      o_dma_valid,
    input  logic      i_dma_ready,
    output dma_beat_t o_dma,

    // a quiesce item has left
    output logic                 o_quiesced_valid,
    output logic [CHANNEL_W-1:0] o_quiesced_channel
);

  import dfh_out_pkg::*;

  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);

  // class queues
  logic [NUM_CLASSES-1:0] queue_push;
  dlv_entry_t queued;
  quiesce_mark_t arrive_mark;
  logic [NUM_CLASSES-1:0] queue_low_room;
  logic [NUM_CLASSES-1:0] head_valid;
  dlv_entry_t [NUM_CLASSES-1:0] head;
  logic [NUM_CLASSES-1:0] head_pop;
  logic dlv_stall_r;

  // selected entry
  dlv_entry_t selected;
  logic select;
  logic entry_push_ready;
  logic entry_valid;
  dlv_entry_t entry;
  logic entry_pop;
  // occupancy of the entry and read fifos is not needed, only their ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(ENTRY_FIFO_DEPTH+1)-1:0] entry_count;
  logic [$clog2(READ_FIFO_DEPTH+1)-1:0] read_count;
  /* verilator lint_on UNUSEDSIGNAL */
  read_req_t read_push;
  logic read_push_ready;
  logic read_valid;
  read_req_t read_req;
  logic read_pop;

  // row window
  logic [NUM_PORTS-1:0] port_ready;
  logic [ROW_INDEX_W-1:0] wr_row;
  logic [ROW_INDEX_W-1:0] release_row;
  logic window_full;
  logic [WINDOW_ROWS-1:0][ROW_W-1:0] window;

  // commands
  logic cmd_push_valid;
  out_cmd_t cmd_push;
  logic cmd_push_ready;
  logic cmd_valid;
  out_cmd_t cmd;
  logic cmd_pop;
  logic [$clog2(CMD_FIFO_DEPTH+1)-1:0] cmd_count;

  // beats
  logic beat_push_valid;
  out_beat_t beat_push;
  logic beat_push_ready;
  logic beat_valid;
  // the class of a beat is used where it enters the fifo
  /* verilator lint_off UNUSEDSIGNAL */
  out_beat_t beat;
  /* verilator lint_on UNUSEDSIGNAL */
  logic beat_pop;
  logic [BEAT_COUNT_W-1:0] beat_count;
  logic stream_done_r;
  logic ring_done_r;
  logic stream_ok;
  logic ring_ok;
  logic quiesced_valid_r;
  logic [CHANNEL_W-1:0] quiesced_channel_r;

  // a quiesce carries its tracker in the unused sequence field
  always_comb begin
    queued = i_dlv;
    if (i_dlv.kind == ITEM_QUIESCE) begin
      queued.seq = SEQ_W'(arrive_mark);
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign queue_push[c] = i_dlv_valid && (i_dlv.class_id == CLASS_W'(c));

    dfh_out_queue #(
        .WIDTH($bits(dlv_entry_t)),
        .DEPTH(QUEUE_DEPTH),
        .SKID (DLV_SKID)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (queue_push[c]),
        .i_push_data (queued),
        .o_head_valid(head_valid[c]),
        .o_head      (head[c]),
        .i_pop       (head_pop[c]),
        .o_low_room  (queue_low_room[c])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dlv_stall_r <= 1'b0;
    end else begin
      dlv_stall_r <= |queue_low_room;
    end
  end

  assign o_dlv_stall = dlv_stall_r;

  // class scheduling
  dfh_out_sched u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_head_valid    (head_valid),
      .i_head          (head),
      .o_pop           (head_pop),
      .i_port_valid    (i_port_valid),
      .i_port_tag      (i_port_tag),
      .i_arrive        (queue_push),
      .i_arrive_quiesce(i_dlv.kind == ITEM_QUIESCE),
      .o_arrive_mark   (arrive_mark),
      .i_entry_room    (entry_push_ready),
      .i_read_room     (read_push_ready),
      .i_class_share   (i_class_share),
      .i_beat          (beat_push_valid && !beat_push.quiesce),
      .i_beat_class    (beat_push.class_id)
  );

  always_comb begin
    selected = head[0];
    for (int c = 1; c < NUM_CLASSES; c++) begin
      if (head_pop[c]) begin
        selected = head[c];
      end
    end
  end

  assign select = |head_pop;
  assign read_push.port = selected.port;
  assign read_push.tag = selected.tag;
  assign read_push.payload_len = selected.payload_len;

  dfh_fifo #(
      .WIDTH($bits(dlv_entry_t)),
      .DEPTH(ENTRY_FIFO_DEPTH)
  ) u_entry_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(select),
      .o_push_ready(entry_push_ready),
      .i_push_data (selected),
      .o_pop_valid (entry_valid),
      .i_pop_ready (entry_pop),
      .o_pop_data  (entry),
      .o_count     (entry_count)
  );

  dfh_fifo #(
      .WIDTH($bits(read_req_t)),
      .DEPTH(READ_FIFO_DEPTH)
  ) u_read_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(select && (selected.kind == ITEM_PACKET)),
      .o_push_ready(read_push_ready),
      .i_push_data (read_push),
      .o_pop_valid (read_valid),
      .i_pop_ready (read_pop),
      .o_pop_data  (read_req),
      .o_count     (read_count)
  );

  // port reads into the row window
  dfh_out_rows u_rows (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req_valid  (read_valid),
      .i_req        (read_req),
      .o_req_pop    (read_pop),
      .i_port_valid (i_port_valid),
      .o_port_ready (port_ready),
      .i_port_tag   (i_port_tag),
      .i_port_data  (i_port_data),
      .i_port_last  (i_port_last),
      .i_release_row(release_row),
      .o_wr_row     (wr_row),
      .o_window_full(window_full),
      .o_window     (window)
  );

  // message walk
  dfh_out_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_entry_valid(entry_valid),
      .i_entry      (entry),
      .o_entry_pop  (entry_pop),
      .i_window     (window),
      .i_wr_row     (wr_row),
      .i_release_row(release_row),
      .i_window_full(window_full),
      .o_cmd_valid  (cmd_push_valid),
      .o_cmd        (cmd_push),
      .i_cmd_ready  (cmd_push_ready),
      .i_cmd_empty  (cmd_count == '0)
  );

  dfh_fifo #(
      .WIDTH($bits(out_cmd_t)),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(cmd_push_valid),
      .o_push_ready(cmd_push_ready),
      .i_push_data (cmd_push),
      .o_pop_valid (cmd_valid),
      .i_pop_ready (cmd_pop),
      .o_pop_data  (cmd),
      .o_count     (cmd_count)
  );

  // beat building
  dfh_out_emit u_emit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_cmd_valid  (cmd_valid),
      .i_cmd        (cmd),
      .o_cmd_pop    (cmd_pop),
      .i_window     (window),
      .i_wr_row     (wr_row),
      .o_release_row(release_row),
      .i_beat_count (beat_count),
      .o_beat_valid (beat_push_valid),
      .o_beat       (beat_push)
  );

  dfh_fifo #(
      .WIDTH($bits(out_beat_t)),
      .DEPTH(BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(beat_push_valid),
      .o_push_ready(beat_push_ready),
      .i_push_data (beat_push),
      .o_pop_valid (beat_valid),
      .i_pop_ready (beat_pop),
      .o_pop_data  (beat),
      .o_count     (beat_count)
  );

  // a beat for both destinations leaves once each has taken it
  // nothing is offered while the unit is in reset, including the first cycle of it
  assign o_out_tvalid = i_rst_n && beat_valid && beat.to_stream && !stream_done_r;
  assign o_out_tdata = beat.beat.data;
  assign o_out_tkeep = beat.beat.keep;
  assign o_out_tlast = beat.beat.last;
  assign o_dma_valid = i_rst_n && beat_valid && beat.to_ring && !ring_done_r;
  assign o_dma = beat.beat;

  assign stream_ok = !beat.to_stream || stream_done_r || i_out_tready;
  assign ring_ok = !beat.to_ring || ring_done_r || i_dma_ready;
  assign beat_pop = beat_valid && stream_ok && ring_ok;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_done_r    <= 1'b0;
      ring_done_r      <= 1'b0;
      quiesced_valid_r <= 1'b0;
    end else begin
      if (beat_pop) begin
        stream_done_r <= 1'b0;
        ring_done_r   <= 1'b0;
      end else begin
        stream_done_r <= stream_done_r || o_out_tvalid && i_out_tready;
        ring_done_r   <= ring_done_r || o_dma_valid && i_dma_ready;
      end
      quiesced_valid_r <= beat_pop && beat.quiesce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_pop && beat.quiesce) begin
      quiesced_channel_r <= beat.channel;
    end
  end

  assign o_port_ready = i_rst_n ? port_ready : '0;
  assign o_quiesced_valid = quiesced_valid_r;
  assign o_quiesced_channel = quiesced_channel_r;

`ifndef SYNTHESIS
  property p_beat_room;
    @(posedge i_clk) disable iff (!i_rst_n) beat_push_valid |-> beat_push_ready;
  endproperty
  a_beat_room :
  assert property (p_beat_room);

  property p_stream_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_out_tvalid && !i_out_tready)
        |=> o_out_tvalid && $stable(
        o_out_tdata
    ) && $stable(
        o_out_tkeep
    ) && $stable(
        o_out_tlast
    );
  endproperty
  a_stream_held :
  assert property (p_stream_held);

  property p_dma_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_dma_valid && !i_dma_ready) |=> o_dma_valid && $stable(
        o_dma
    );
  endproperty
  a_dma_held :
  assert property (p_dma_held);

`endif

endmodule
