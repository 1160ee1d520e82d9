module dfh_out
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // channel group gates of the per-channel counts
    input  logic                  i_group_gating,
    output logic [NUM_GROUPS-1:0] o_group_clk_en,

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

    // popped elements from the release engine
    input  logic                          i_rel_valid,
    input  rel_entry_t                    i_rel,
    output logic       [ NUM_CLASSES-1:0] o_rel_room,
    output logic       [NUM_CHANNELS-1:0] o_direct_busy,

    // rows of released packets from the reorder buffer
    input  logic                      i_relrow_valid,
    output logic                      o_relrow_ready,
    input  logic         [CELL_W-1:0] i_relrow_cell,
    input  item_header_t              i_relrow_header,
    input  logic         [ ROW_W-1:0] i_relrow_data,
    input  logic                      i_relrow_last,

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
    output logic [CHANNEL_W-1:0] o_quiesced_channel,

    // counter corrections for data that release trims away
    output logic     o_fix_valid,
    output cnt_fix_t o_fix,
    input  logic     i_fix_room,
    output logic     o_fix_busy,
    output logic     o_release_staged
);

  import dfh_out_pkg::*;

  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);

  // class queues
  logic [NUM_CLASSES-1:0] queue_push;
  live_entry_t queued;
  quiesce_mark_t arrive_mark;
  logic [NUM_CLASSES-1:0] queue_low_room;
  logic [NUM_CLASSES-1:0] head_valid;
  live_entry_t [NUM_CLASSES-1:0] head_entry;
  dlv_entry_t [NUM_CLASSES-1:0] head;
  logic [NUM_CLASSES-1:0][CHANNEL_W-1:0] head_channel;
  logic [NUM_CLASSES-1:0] head_popped;
  logic [NUM_CLASSES-1:0] head_wait;
  logic [NUM_CLASSES-1:0] head_pop;
  logic dlv_stall_r;

  // per-channel counts
  logic direct_after_pop;
  logic [DIRECT_COUNT_W-1:0] release_older_direct;
  logic leave;
  logic leave_release;
  logic [CHANNEL_W-1:0] leave_channel;

  // release staging and rows
  logic [NUM_CLASSES-1:0] stage_valid;
  rel_entry_t [NUM_CLASSES-1:0] stage_head;
  logic [NUM_CLASSES-1:0] stage_waiting;
  logic [NUM_CLASSES-1:0] rel_ready;
  logic [NUM_CLASSES-1:0] rel_rows;
  logic [NUM_CLASSES-1:0] rel_pop;
  logic [NUM_CLASSES-1:0] rel_room;
  logic relrow_ready;
  logic relrow_valid;
  logic [ROW_W-1:0] relrow_data;
  logic relrow_last;
  logic relrow_take;
  logic cand_valid;
  logic [CELL_W-1:0] cand_cell;
  // sequence and count reach the entry through the trim
  /* verilator lint_off UNUSEDSIGNAL */
  item_header_t cand_header;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SEQ_W-1:0] cand_seq;
  logic [COUNT_W-1:0] cand_head_skip;
  logic [SEQ_W-1:0] cand_count;
  logic [SEQ_W-1:0] cand_end;
  logic [COUNT_W-1:0] cand_drop;
  logic cand_select;
  logic fix_room_r;
  logic trim_busy;

  // selected entry
  dlv_entry_t selected_live;
  // the first cell is matched at the staging head
  /* verilator lint_off UNUSEDSIGNAL */
  rel_entry_t selected_rel;
  /* verilator lint_on UNUSEDSIGNAL */
  dlv_entry_t released;
  walk_entry_t selected;
  logic select;
  logic select_release;
  logic sel_valid_r;
  logic sel_release_r;
  logic sel_held_r;
  logic sel_marker_r;
  logic [COUNT_W-1:0] sel_drop_r;
  logic snapshot_select;
  logic marker_select;
  logic [CHANNEL_W-1:0] sel_channel_r;
  logic [SEQ_W-1:0] sel_seq_r;
  logic [SEQ_W-1:0] sel_count_r;
  logic [SEQ_W-1:0] sel_end_r;
  logic entry_push_ready;
  logic entry_valid;
  walk_entry_t entry;
  logic entry_pop;
  logic entry_marker;
  logic walk_valid;
  walk_entry_t walk_entry;
  logic trim_valid;
  logic [SEQ_W-1:0] trim_seq;
  logic [SEQ_W-1:0] trim_count;
  logic [SEQ_W-1:0] mark_from;
  logic [SEQ_W-1:0] mark_end;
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
  logic stream_valid_r;
  logic [OUT_DATA_W-1:0] stream_data_r;
  logic [OUT_KEEP_W-1:0] stream_keep_r;
  logic stream_last_r;
  logic dma_valid_r;
  dma_beat_t dma_r;
  logic stream_free;
  logic ring_free;
  logic outputs_empty;
  logic quiesced_valid_r;
  logic [CHANNEL_W-1:0] quiesced_channel_r;

  // per-channel counts of direct entries and popped elements
  dfh_out_track u_track (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_test_mode           (i_test_mode),
      .i_group_gating        (i_group_gating),
      .o_group_clk_en        (o_group_clk_en),
      .i_direct_arrive       (i_dlv_valid),
      .i_direct_channel      (i_dlv.channel),
      .i_release_arrive      (i_rel_valid),
      .i_release_channel     (i_rel.channel),
      .i_leave               (leave),
      .i_leave_release       (leave_release),
      .i_leave_channel       (leave_channel),
      .o_direct_after_pop    (direct_after_pop),
      .o_release_older_direct(release_older_direct),
      .i_head_channel        (head_channel),
      .o_head_popped         (head_popped),
      .o_direct_busy         (o_direct_busy)
  );

  // a quiesce carries its tracker in the unused sequence field
  always_comb begin
    queued.after_pop = direct_after_pop;
    queued.entry = i_dlv;
    if (i_dlv.kind == ITEM_QUIESCE) begin
      queued.entry.seq = SEQ_W'(arrive_mark);
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
    assign queue_push[c] = i_dlv_valid && (i_dlv.class_id == CLASS_W'(c));

    dfh_out_queue #(
        .WIDTH($bits(live_entry_t)),
        .DEPTH(QUEUE_DEPTH),
        .SKID (DLV_SKID)
    ) u_queue (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push      (queue_push[c]),
        .i_push_data (queued),
        .o_head_valid(head_valid[c]),
        .o_head      (head_entry[c]),
        .i_pop       (head_pop[c]),
        .o_low_room  (queue_low_room[c])
    );

    // a direct entry waits for the popped elements of its channel that arrived before it
    assign head[c] = head_entry[c].entry;
    assign head_channel[c] = head_entry[c].entry.channel;
    assign head_wait[c] = head_entry[c].after_pop && head_popped[c];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dlv_stall_r <= 1'b0;
    end else begin
      dlv_stall_r <= |queue_low_room;
    end
  end

  assign o_dlv_stall = dlv_stall_r;

  // release staging per class
  dfh_out_stage u_stage (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_rel_valid           (i_rel_valid),
      .i_rel                 (i_rel),
      .i_older_direct        (release_older_direct),
      .o_rel_room            (rel_room),
      .i_direct_leave        (leave && !leave_release),
      .i_direct_leave_channel(leave_channel),
      .o_head_valid          (stage_valid),
      .o_head                (stage_head),
      .o_head_waiting        (stage_waiting),
      .i_pop                 (rel_pop)
  );

  dfh_out_relrow u_relrow (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_relrow_valid  (i_relrow_valid && i_rst_n),
      .o_relrow_ready  (relrow_ready),
      .i_relrow_cell   (i_relrow_cell),
      .i_relrow_header (i_relrow_header),
      .i_relrow_data   (i_relrow_data),
      .i_relrow_last   (i_relrow_last),
      .o_row_valid     (relrow_valid),
      .o_row_data      (relrow_data),
      .o_row_last      (relrow_last),
      .i_row_take      (relrow_take),
      .o_cand_valid    (cand_valid),
      .o_cand_cell     (cand_cell),
      .o_cand_header   (cand_header),
      .o_cand_seq      (cand_seq),
      .o_cand_head_skip(cand_head_skip),
      .o_cand_count    (cand_count),
      .o_cand_end      (cand_end),
      .o_cand_drop     (cand_drop),
      .i_cand_select   (cand_select),
      .i_sel_valid     (sel_valid_r),
      .i_sel_held      (sel_held_r),
      .i_sel_marker    (sel_marker_r),
      .i_sel_channel   (sel_channel_r),
      .i_sel_seq       (sel_seq_r),
      .i_sel_count     (sel_count_r),
      .i_sel_end       (sel_end_r),
      .o_mark_from     (mark_from),
      .o_mark_end      (mark_end)
  );

  // trimmed markers and counter corrections
  dfh_out_trim u_trim (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sel_valid  (sel_valid_r),
      .i_sel_marker (sel_marker_r),
      .i_sel_channel(sel_channel_r),
      .i_sel_seq    (sel_seq_r),
      .i_sel_drop   (sel_drop_r),
      .i_mark_from  (mark_from),
      .i_mark_end   (mark_end),
      .o_trim_valid (trim_valid),
      .o_trim_seq   (trim_seq),
      .o_trim_count (trim_count),
      .i_trim_pop   (entry_pop && entry_marker),
      .o_fix_valid  (o_fix_valid),
      .o_fix        (o_fix),
      .o_busy       (trim_busy)
  );

  // Every release selection can make a correction, so none is selected while dfh_csr lacks room
  // for the corrections that can be on their way.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_room_r <= 1'b1;
    end else begin
      fix_room_r <= i_fix_room;
    end
  end

  // A release selection can make a correction, so a staged element keeps the clock running for
  // the cycle after it, and the trim stages for the cycles after that.
  assign o_fix_busy = (sel_valid_r && sel_release_r) || trim_busy;
  assign o_release_staged = (stage_valid != '0);

  // a held packet leaves when the release row port presents its first cell
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rel_rows[c] = (stage_head[c].elem_kind == ELEM_HELD);
      rel_ready[c] = stage_valid[c] && !stage_waiting[c] && fix_room_r
          && (!rel_rows[c] || (cand_valid && (cand_cell == stage_head[c].first_cell)));
    end
  end

  // class scheduling
  dfh_out_sched u_sched (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_head_valid    (head_valid),
      .i_head          (head),
      .o_pop           (head_pop),
      .i_head_wait     (head_wait),
      .i_rel_ready     (rel_ready),
      .i_rel_rows      (rel_rows),
      .o_rel_pop       (rel_pop),
      .i_port_valid    (i_port_valid),
      .i_port_tag      (i_port_tag),
      .i_arrive        (queue_push),
      .i_arrive_quiesce(i_dlv.kind == ITEM_QUIESCE),
      .o_arrive_mark   (arrive_mark),
      .i_entry_room    (entry_push_ready),
      .i_read_room     (read_push_ready),
      .i_class_share   (i_class_share),
      .i_beat          (beat_push_valid && (beat_push.to_stream || beat_push.to_ring)),
      .i_beat_class    (beat_push.class_id)
  );

  always_comb begin
    selected_live = head[0];
    selected_rel  = stage_head[0];
    for (int c = 1; c < NUM_CLASSES; c++) begin
      if (head_pop[c]) begin
        selected_live = head[c];
      end
      if (rel_pop[c]) begin
        selected_rel = stage_head[c];
      end
    end
  end

  // record fields of a held packet come from its item header, trimmed against the next sequence
  always_comb begin
    released = '0;
    released.channel = selected_rel.channel;
    released.class_id = selected_rel.class_id;
    released.dest_stream = selected_rel.dest_stream;
    released.dest_ring = selected_rel.dest_ring;
    released.ring = selected_rel.ring;
    if (selected_rel.elem_kind == ELEM_HELD) begin
      released.kind = ITEM_PACKET;
      released.line = cand_header.line;
      released.port = cand_header.port;
      released.flags = cand_header.flags;
      released.seq = cand_seq;
      released.count = cand_count;
      released.head_skip = cand_head_skip;
      released.timestamp = cand_header.timestamp;
      released.payload_len = cand_header.payload_len;
      released.framing = cand_header.framing;
    end else begin
      released.kind = selected_rel.content.kind;
      released.session_start = selected_rel.content.session_start;
      released.line = selected_rel.content.line;
      released.port = selected_rel.content.port;
      released.flags = selected_rel.content.flags;
      released.seq = selected_rel.content.seq;
      released.count = selected_rel.content.count;
      released.timestamp = selected_rel.content.timestamp;
    end
  end

  assign select_release = |rel_pop;
  assign select = |head_pop || select_release;
  assign cand_select = select_release && (selected_rel.elem_kind == ELEM_HELD);
  assign selected.from_release = select_release;
  assign selected.entry = select_release ? released : selected_live;
  assign read_push.from_release = select_release;
  assign read_push.port = selected.entry.port;
  assign read_push.tag = selected.entry.tag;
  assign read_push.payload_len = selected.entry.payload_len;

  // the next sequence of the channel moves with every selection but a quiesce or a snapshot
  // packet, direct or held, whose sequences are the snapshot line's own
  assign snapshot_select = (select_release ? cand_select : (selected_live.kind == ITEM_PACKET))
      && selected.entry.flags[FLAG_SNAPSHOT];

  // a released lost range is trimmed like a packet, a session start sets the next sequence
  assign marker_select = select_release && (selected_rel.elem_kind != ELEM_HELD)
      && (selected_rel.content.kind == ITEM_MARKER) && !selected_rel.content.session_start;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_valid_r <= 1'b0;
    end else begin
      sel_valid_r <= select && (selected.entry.kind != ITEM_QUIESCE) && !snapshot_select;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select) begin
      sel_release_r <= select_release;
      sel_held_r    <= cand_select;
      sel_marker_r  <= marker_select;
      sel_drop_r    <= (cand_select && cand_header.flags[FLAG_RECOVERED]) ? cand_drop : '0;
      sel_channel_r <= selected.entry.channel;
      sel_seq_r     <= selected.entry.seq;
      sel_count_r   <= selected.entry.count;
      sel_end_r     <= cand_end;
    end
  end

  dfh_fifo #(
      .WIDTH($bits(walk_entry_t)),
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
      .i_push_valid(select && (selected.entry.kind == ITEM_PACKET)),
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
      .i_rel_valid  (relrow_valid),
      .i_rel_data   (relrow_data),
      .i_rel_last   (relrow_last),
      .o_rel_take   (relrow_take),
      .i_release_row(release_row),
      .o_wr_row     (wr_row),
      .o_window_full(window_full),
      .o_window     (window)
  );

  // a released marker waits at the walk for its trimmed range
  assign entry_marker = entry.from_release && (entry.entry.kind == ITEM_MARKER)
      && !entry.entry.session_start;
  assign walk_valid = entry_valid && (!entry_marker || trim_valid);

  always_comb begin
    walk_entry = entry;
    if (entry_marker) begin
      walk_entry.entry.seq   = trim_seq;
      walk_entry.entry.count = trim_count;
    end
  end

  // message walk
  dfh_out_walk u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_entry_valid(walk_valid),
      .i_entry      (walk_entry),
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

  // output registers. a beat leaves the fifo once every destination register named by it
  // can take it, and a quiesce only when both are empty
  assign stream_free = !stream_valid_r || i_out_tready;
  assign ring_free = !dma_valid_r || i_dma_ready;
  assign outputs_empty = !stream_valid_r && !dma_valid_r;
  assign beat_pop = beat_valid && (beat.quiesce ? outputs_empty
      : ((!beat.to_stream || stream_free) && (!beat.to_ring || ring_free)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stream_valid_r   <= 1'b0;
      dma_valid_r      <= 1'b0;
      quiesced_valid_r <= 1'b0;
    end else begin
      if (beat_pop && beat.to_stream) begin
        stream_valid_r <= 1'b1;
      end else if (i_out_tready) begin
        stream_valid_r <= 1'b0;
      end
      if (beat_pop && beat.to_ring) begin
        dma_valid_r <= 1'b1;
      end else if (i_dma_ready) begin
        dma_valid_r <= 1'b0;
      end
      quiesced_valid_r <= beat_pop && beat.quiesce;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_pop && beat.to_stream) begin
      stream_data_r <= beat.beat.data;
      stream_keep_r <= beat.beat.keep;
      stream_last_r <= beat.beat.last;
    end
    if (beat_pop && beat.to_ring) begin
      dma_r <= beat.beat;
    end
    if (beat_pop && beat.quiesce) begin
      quiesced_channel_r <= beat.channel;
    end
  end

  // nothing is offered while the unit is in reset, including the first cycle of it
  assign o_out_tvalid = i_rst_n && stream_valid_r;
  assign o_out_tdata = stream_data_r;
  assign o_out_tkeep = stream_keep_r;
  assign o_out_tlast = stream_last_r;
  assign o_dma_valid = i_rst_n && dma_valid_r;
  assign o_dma = dma_r;

  // An entry ends its count one cycle after it is selected. The entry fifo keeps selection order
  // from there on, so nothing selected later can overtake it, and a release pop of the channel
  // need not wait for its records to reach the outputs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      leave <= 1'b0;
    end else begin
      leave <= select;
    end
  end

  always_ff @(posedge i_clk) begin
    if (select) begin
      leave_release <= select_release;
      leave_channel <= selected.entry.channel;
    end
  end

  assign o_port_ready = i_rst_n ? port_ready : '0;
  assign o_relrow_ready = i_rst_n && relrow_ready;
  assign o_rel_room = rel_room;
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

  property p_release_header_channel;
    @(posedge i_clk) disable iff (!i_rst_n) cand_select |-> (cand_header.channel == selected_rel.channel);
  endproperty
  a_release_header_channel :
  assert property (p_release_header_channel);

  property p_release_element_kind;
    @(posedge i_clk) disable iff (!i_rst_n) (select_release && (selected_rel.elem_kind != ELEM_HELD))
        |-> (selected_rel.content.kind inside {ITEM_MARKER, ITEM_QUIESCE});
  endproperty
  a_release_element_kind :
  assert property (p_release_element_kind);

  // only release ends are forwarded into the trim, because a direct entry of the channel
  // must have left before a release element of it can be selected
  property p_no_direct_forward;
    @(posedge i_clk) disable iff (!i_rst_n) select_release
        |-> !(sel_valid_r && !sel_release_r && (sel_channel_r == selected_rel.channel));
  endproperty
  a_no_direct_forward :
  assert property (p_no_direct_forward);

  property p_relrow_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_relrow_valid && !o_relrow_ready) |=> i_relrow_valid;
  endproperty
  a_relrow_held :
  assert property (p_relrow_held);

`endif

endmodule
