module dfh_gap
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_test_mode,
    output logic o_init_done,

    // power manager
    input  logic                  i_group_gating,
    output logic [NUM_GROUPS-1:0] o_group_clk_en,
    output logic                  o_busy,

    // commands from the channel pipeline
    input  logic     i_cmd_valid,
    input  gap_cmd_t i_cmd,
    output logic     o_stall,

    // offers taken in the pipeline's decision cycle
    output logic                 o_rec_valid,
    output logic [GAP_REC_W-1:0] o_rec,
    output logic [    TAG_W-1:0] o_rec_tag,
    input  logic                 i_rec_take,
    output logic                 o_ctrl_valid,
    output logic [   CTRL_W-1:0] o_ctrl,
    input  logic                 i_ctrl_take,
    output logic                 o_ctrl_second_valid,
    output logic [   CTRL_W-1:0] o_ctrl_second,
    input  logic                 i_ctrl_second_take,

    // reads by the pipeline, data one cycle after the address
    input  logic                    i_rd_valid,
    input  logic [   CHANNEL_W-1:0] i_rd_channel,
    output logic [    APPEND_W-1:0] o_pop_count,
    output logic [CELL_COUNT_W-1:0] o_freed_cells,
    output logic [CELL_COUNT_W-1:0] o_freed_total,

    // channel pops, one cycle after the pop
    output logic                 o_pop_valid,
    output logic [CHANNEL_W-1:0] o_pop_channel,

    // written bits in dfh_buf
    output logic [CELL_W-1:0] o_written_cell,
    input  logic              i_written,

    // dequeue requests to dfh_buf in pop order
    output logic              o_deq_valid,
    input  logic              i_deq_ready,
    output logic [CELL_W-1:0] o_deq_cell,
    output logic              o_deq_discard,

    // release entries to dfh_out
    output logic                          o_rel_valid,
    output rel_entry_t                    o_rel,
    input  logic       [ NUM_CLASSES-1:0] i_rel_room,
    input  logic       [NUM_CHANNELS-1:0] i_direct_busy,

    // freed cells from dfh_buf
    input logic       i_free_valid,
    input cell_free_t i_free,

    // status
    output logic [GAP_REC_W:0] o_free_records
);

  localparam int ELEM_RECORD_W = $bits(elem_record_t);
  localparam int DEST_W = $bits(gap_dest_t);
  localparam int LINK_W = $bits(gap_link_t);
  localparam int NODE_QUEUE_COUNT_W = $clog2(NUM_NODES + 4);

  logic init_done_r;
  logic [CHANNEL_W-1:0] init_index_r;
  logic init_wr;

  // command side
  logic node_valid;
  logic [NODE_W-1:0] node;
  logic node_take;
  logic link_wr;
  logic [NODE_W-1:0] link_wr_node;
  gap_link_t link_wr_data;
  logic rec_content_wr;
  logic [GAP_REC_W-1:0] rec_content_wr_index;
  logic ctrl_content_wr;
  logic [CTRL_W-1:0] ctrl_content_wr_index;
  elem_record_t content_wr_data;
  logic dest_wr;
  logic [CHANNEL_W-1:0] dest_wr_channel;
  gap_dest_t dest_wr_data;
  logic [NUM_CHANNELS-1:0][CLASS_W-1:0] classes;
  logic wake;
  logic [QUEUE_W-1:0] wake_queue;
  gap_link_t wake_link;
  logic [NODE_W-1:0] wake_anchor;
  logic [APPEND_W-1:0] wake_pops;
  logic [APPEND_W-1:0] wake_appends;
  logic [APPEND_W-1:0] discard_appends;
  logic cmd_rec_free;
  logic [GAP_REC_W-1:0] cmd_rec_free_index;
  logic linked;
  elem_kind_e linked_kind;
  logic [ELEM_W-1:0] linked_elem;
  logic cmd_done;
  logic [CHANNEL_W-1:0] cmd_channel;
  logic [CELL_COUNT_W-1:0] cmd_cells;
  logic [SEG_COUNT_W:0] listed_delta;

  // release engine
  logic link_rd;
  logic [NODE_W-1:0] link_rd_node;
  gap_link_t link_rd_data;
  logic content_rd;
  logic [GAP_REC_W-1:0] rec_content_rd_index;
  logic [CTRL_W-1:0] ctrl_content_rd_index;
  elem_record_t rec_content;
  elem_record_t ctrl_content;
  logic dest_rd;
  logic [CHANNEL_W-1:0] dest_rd_channel;
  gap_dest_t dest_rd_data;
  logic node_free;
  logic [NODE_W-1:0] node_free_node;
  logic rel_rec_free;
  logic [GAP_REC_W-1:0] rel_rec_free_index;
  logic rel_ctrl_free;
  logic [CTRL_W-1:0] rel_ctrl_free_index;
  logic popped;
  logic [QUEUE_W-1:0] popped_queue;
  logic [ELEM_W-1:0] popped_elem;

  // pools
  logic rec_fill;
  logic [GAP_REC_W-1:0] rec_fill_index;
  logic [TAG_W-1:0] rec_tag_rd;
  logic tag_wr;
  logic [GAP_REC_W-1:0] tag_wr_index;
  logic [TAG_W-1:0] tag_wr_data;
  logic [TAG_W-1:0] fill_tag;
  logic rec_fill_r;
  logic [TAG_W-1:0] offer_tag_r;
  logic offer_row_wr_r;
  logic [TAG_W-1:0] offer_row_data_r;
  /* verilator lint_off UNUSEDSIGNAL */
  logic ctrl_fill;
  logic [CTRL_W-1:0] ctrl_fill_index;
  logic rec_second_valid;
  logic [GAP_REC_W-1:0] rec_second;
  logic node_next_valid;
  logic [NODE_W-1:0] node_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(NUM_CTRL_ELEMS):0] ctrl_free_count;
  logic recycled_valid;
  logic [NODE_W-1:0] recycled_node;
  logic [NODE_QUEUE_COUNT_W-1:0] recycled_count;
  logic [NODE_W-1:0] fresh_r;
  logic fresh_valid;

  // activity and channel group clocks
  logic cmd_busy;
  logic rel_busy;
  logic node_busy;
  logic rec_busy;
  logic ctrl_busy;
  logic [NUM_GROUPS-1:0] cmd_group_clk_en;
  logic [NUM_GROUPS-1:0] cmd_groups;
  logic [NUM_GROUPS-1:0] rel_group_clk_en;

  // cell accounting
  logic free_r;
  logic [CHANNEL_W-1:0] free_channel_r;
  logic [CELL_COUNT_W-1:0] free_cells_r;
  logic [CELL_COUNT_W-1:0] freed_rd;
  logic [CELL_COUNT_W-1:0] freed_base;
  logic [CELL_COUNT_W-1:0] freed_sum;
  logic freed_wr_r;
  logic [CHANNEL_W-1:0] freed_wr_channel_r;
  logic [CELL_COUNT_W-1:0] freed_wr_sum_r;
  logic [CELL_COUNT_W-1:0] freed_total_r;
  logic [CELL_COUNT_W-1:0] pipeline_freed;
  logic rd_in_init_r;
  logic rd_forward_r;
  logic [CELL_COUNT_W-1:0] rd_forward_sum_r;

  // the walk writes every queue row once, then traffic may start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_index_r <= init_index_r + 1'b1;
      if (32'(init_index_r) == NUM_CHANNELS - 1) begin
        init_done_r <= 1'b1;
      end
    end
  end

  assign init_wr = !init_done_r;
  assign o_init_done = init_done_r;

  dfh_gap_cmd u_cmd (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (init_done_r),
      .i_init_wr           (init_wr),
      .i_init_channel      (init_index_r),
      .i_test_mode         (i_test_mode),
      .i_group_gating      (i_group_gating),
      .o_group_clk_en      (cmd_group_clk_en),
      .o_cmd_groups        (cmd_groups),
      .o_busy              (cmd_busy),
      .i_cmd_valid         (i_cmd_valid),
      .i_cmd               (i_cmd),
      .o_stall             (o_stall),
      .i_node_valid        (node_valid),
      .i_node              (node),
      .o_node_take         (node_take),
      .o_link_wr           (link_wr),
      .o_link_wr_node      (link_wr_node),
      .o_link_wr_data      (link_wr_data),
      .o_rec_content_wr    (rec_content_wr),
      .o_rec_content_index (rec_content_wr_index),
      .o_ctrl_content_wr   (ctrl_content_wr),
      .o_ctrl_content_index(ctrl_content_wr_index),
      .o_content           (content_wr_data),
      .o_dest_wr           (dest_wr),
      .o_dest_channel      (dest_wr_channel),
      .o_dest              (dest_wr_data),
      .o_wake              (wake),
      .o_wake_queue        (wake_queue),
      .o_wake_link         (wake_link),
      .o_wake_anchor       (wake_anchor),
      .o_wake_pops         (wake_pops),
      .o_wake_appends      (wake_appends),
      .o_discard_appends   (discard_appends),
      .o_class             (classes),
      .o_rec_free          (cmd_rec_free),
      .o_rec_free_index    (cmd_rec_free_index),
      .o_linked            (linked),
      .o_linked_kind       (linked_kind),
      .o_linked_elem       (linked_elem),
      .o_cmd_done          (cmd_done),
      .o_cmd_channel       (cmd_channel),
      .o_cmd_cells         (cmd_cells),
      .o_listed_delta      (listed_delta)
  );

  dfh_gap_rel u_rel (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_init_wr           (init_wr),
      .i_init_channel      (init_index_r),
      .i_test_mode         (i_test_mode),
      .i_group_gating      (i_group_gating),
      .i_cmd_groups        (cmd_groups),
      .o_group_clk_en      (rel_group_clk_en),
      .o_busy              (rel_busy),
      .i_wake              (wake),
      .i_wake_queue        (wake_queue),
      .i_wake_link         (wake_link),
      .i_wake_anchor       (wake_anchor),
      .i_wake_pops         (wake_pops),
      .i_wake_appends      (wake_appends),
      .i_discard_appends   (discard_appends),
      .i_class             (classes),
      .i_rd_valid          (i_rd_valid),
      .i_rd_channel        (i_rd_channel),
      .o_rd_pops           (o_pop_count),
      .o_link_rd           (link_rd),
      .o_link_rd_node      (link_rd_node),
      .i_link_rd_data      (link_rd_data),
      .o_content_rd        (content_rd),
      .o_rec_content_index (rec_content_rd_index),
      .o_ctrl_content_index(ctrl_content_rd_index),
      .i_rec_content       (rec_content),
      .i_ctrl_content      (ctrl_content),
      .o_dest_rd           (dest_rd),
      .o_dest_channel      (dest_rd_channel),
      .i_dest              (dest_rd_data),
      .o_node_free         (node_free),
      .o_node_free_node    (node_free_node),
      .o_rec_free          (rel_rec_free),
      .o_rec_free_index    (rel_rec_free_index),
      .o_ctrl_free         (rel_ctrl_free),
      .o_ctrl_free_index   (rel_ctrl_free_index),
      .o_written_cell      (o_written_cell),
      .i_written           (i_written),
      .o_deq_valid         (o_deq_valid),
      .i_deq_ready         (i_deq_ready),
      .o_deq_cell          (o_deq_cell),
      .o_deq_discard       (o_deq_discard),
      .o_rel_valid         (o_rel_valid),
      .o_rel               (o_rel),
      .i_rel_room          (i_rel_room),
      .i_direct_busy       (i_direct_busy),
      .o_popped            (popped),
      .o_popped_queue      (popped_queue),
      .o_popped_elem       (popped_elem)
  );

  // links, written by the command side and read by the release engine
  // Ram enables are gated by reset, because the flops behind them are random until the first
  // reset edge.
  dfh_ram_1r1w #(
      .DEPTH(NUM_NODES),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && link_wr),
      .i_wr_addr (link_wr_node),
      .i_wr_data (link_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && link_rd),
      .i_rd_addr (link_rd_node),
      .o_rd_data (link_rd_data)
  );

  // marker and control element records
  dfh_ram_1r1w #(
      .DEPTH(NUM_GAP_RECORDS),
      .WIDTH(ELEM_RECORD_W)
  ) u_rec_content_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && rec_content_wr),
      .i_wr_addr (rec_content_wr_index),
      .i_wr_data (content_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && content_rd),
      .i_rd_addr (rec_content_rd_index),
      .o_rd_data (rec_content)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_CTRL_ELEMS),
      .WIDTH(ELEM_RECORD_W)
  ) u_ctrl_content_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && ctrl_content_wr),
      .i_wr_addr (ctrl_content_wr_index),
      .i_wr_data (content_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && content_rd),
      .i_rd_addr (ctrl_content_rd_index),
      .o_rd_data (ctrl_content)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(DEST_W)
  ) u_dest_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && dest_wr),
      .i_wr_addr (dest_wr_channel),
      .i_wr_data (dest_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && dest_rd),
      .i_rd_addr (dest_rd_channel),
      .o_rd_data (dest_rd_data)
  );

  // gap records with their tags, and control elements
  dfh_gap_pool #(
      .SIZE(NUM_GAP_RECORDS)
  ) u_rec_pool (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (init_done_r),
      .o_offer_valid (o_rec_valid),
      .o_offer       (o_rec),
      .o_fill        (rec_fill),
      .o_fill_index  (rec_fill_index),
      .i_take        (i_rec_take),
      .o_second_valid(rec_second_valid),
      .o_second      (rec_second),
      .i_second_take (1'b0),
      .i_free_a      (cmd_rec_free),
      .i_free_a_index(cmd_rec_free_index),
      .i_free_b      (rel_rec_free),
      .i_free_b_index(rel_rec_free_index),
      .o_free_count  (o_free_records),
      .o_busy        (rec_busy)
  );

  // record tags
  assign tag_wr = i_rst_n && (i_rec_take || (init_wr && (32'(init_index_r) < NUM_GAP_RECORDS)));
  assign tag_wr_index = init_wr ? GAP_REC_W'(init_index_r) : o_rec;
  assign tag_wr_data = init_wr ? '0 : o_rec_tag;

  // The ram is read at the bitmap's next record whether or not the offer moves to it, because
  // the take arrives too late for a read address. A taken record leaves the offer, and it can be
  // offered again only after its write.
  dfh_ram_1r1w #(
      .DEPTH(NUM_GAP_RECORDS),
      .WIDTH(TAG_W)
  ) u_tag_ram (
      .i_clk     (i_clk),
      .i_wr_en   (tag_wr),
      .i_wr_addr (tag_wr_index),
      .i_wr_data (tag_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n),
      .i_rd_addr (rec_fill_index),
      .o_rd_data (fill_tag)
  );

  // The row under an empty offer is still written by a take or the walk, and the copy follows
  // it, so the tag seen at the port is the row of the offered record in every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_fill_r     <= 1'b0;
      offer_row_wr_r <= 1'b0;
    end else begin
      rec_fill_r     <= rec_fill;
      offer_row_wr_r <= tag_wr && (tag_wr_index == o_rec);
    end
  end

  always_ff @(posedge i_clk) begin
    offer_row_data_r <= tag_wr_data;
    if (i_rst_n && offer_row_wr_r && !rec_fill_r) begin
      offer_tag_r <= offer_row_data_r;
    end else begin
      offer_tag_r <= rec_tag_rd;
    end
  end

  assign rec_tag_rd = rec_fill_r ? fill_tag : offer_tag_r;
  assign o_rec_tag  = rec_tag_rd + 1'b1;

  // A session start behind queued elements and its lost range each need a control element in
  // one decision, so the pool keeps two offers and refills both in the cycle after a take.
  dfh_gap_pool #(
      .SIZE  (NUM_CTRL_ELEMS),
      .SECOND(1'b1)
  ) u_ctrl_pool (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (init_done_r),
      .o_offer_valid (o_ctrl_valid),
      .o_offer       (o_ctrl),
      .o_fill        (ctrl_fill),
      .o_fill_index  (ctrl_fill_index),
      .i_take        (i_ctrl_take),
      .o_second_valid(o_ctrl_second_valid),
      .o_second      (o_ctrl_second),
      .i_second_take (i_ctrl_second_take),
      .i_free_a      (rel_ctrl_free),
      .i_free_a_index(rel_ctrl_free_index),
      .i_free_b      (1'b0),
      .i_free_b_index('0),
      .o_free_count  (ctrl_free_count),
      .o_busy        (ctrl_busy)
  );

  // untouched nodes from a counter, returned ones from a ram queue
  dfh_gap_queue #(
      .WIDTH(NODE_W),
      .DEPTH(NUM_NODES)
  ) u_node_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (node_free),
      .i_push_data (node_free_node),
      .o_pop_valid (recycled_valid),
      .i_pop       (node_take && recycled_valid),
      .o_pop_data  (recycled_node),
      .o_count     (recycled_count),
      .o_busy      (node_busy),
      .o_next_valid(node_next_valid),
      .o_next_data (node_next)
  );

  assign fresh_valid = (fresh_r != ANCHOR_BASE);
  assign node_valid = recycled_valid || fresh_valid;
  assign node = recycled_valid ? recycled_node : fresh_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= '0;
    end else if (node_take && !recycled_valid) begin
      fresh_r <= fresh_r + 1'b1;
    end
  end

  // freed cells per channel, read, added and written one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r     <= 1'b0;
      freed_wr_r <= 1'b0;
    end else begin
      free_r     <= i_free_valid;
      freed_wr_r <= free_r;
    end
  end

  always_ff @(posedge i_clk) begin
    free_channel_r     <= i_free.channel;
    free_cells_r       <= CELL_COUNT_W'(i_free.cells);
    freed_wr_channel_r <= free_channel_r;
    freed_wr_sum_r     <= freed_sum;
  end

  assign freed_base = (freed_wr_r && (freed_wr_channel_r == free_channel_r)) ? freed_wr_sum_r :
      freed_rd;
  assign freed_sum = freed_base + free_cells_r;

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CELL_COUNT_W)
  ) u_freed_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (free_r || init_wr)),
      .i_wr_addr (init_wr ? init_index_r : free_channel_r),
      .i_wr_data (init_wr ? '0 : freed_sum),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && i_free_valid),
      .i_rd_addr (i_free.channel),
      .o_rd_data (freed_rd)
  );

  // The pipeline reads a copy written by the same port. The add of the cycle before is still
  // being written, so it is forwarded, and the read sees every free before its own cycle.
  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CELL_COUNT_W)
  ) u_pipeline_freed_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (free_r || init_wr)),
      .i_wr_addr (init_wr ? init_index_r : free_channel_r),
      .i_wr_data (init_wr ? '0 : freed_sum),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && i_rd_valid),
      .i_rd_addr (i_rd_channel),
      .o_rd_data (pipeline_freed)
  );

  // every count is zero during the walk, whatever the row holds yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_in_init_r <= 1'b1;
      rd_forward_r <= 1'b0;
      rd_forward_sum_r <= '0;
    end else if (i_rd_valid) begin
      rd_in_init_r <= init_wr;
      rd_forward_r <= free_r && (free_channel_r == i_rd_channel);
      rd_forward_sum_r <= freed_sum;
    end
  end

  always_comb begin
    o_freed_cells = pipeline_freed;
    if (rd_forward_r) o_freed_cells = rd_forward_sum_r;
    if (rd_in_init_r) o_freed_cells = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      freed_total_r <= '0;
    end else if (i_free_valid) begin
      freed_total_r <= freed_total_r + CELL_COUNT_W'(i_free.cells);
    end
  end

  // channel groups, each side with its own gates
  assign o_group_clk_en = cmd_group_clk_en | rel_group_clk_en;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_pop_valid   <= 1'b0;
      o_pop_channel <= '0;
    end else begin
      o_pop_valid <= popped && (popped_queue != DISCARD_QUEUE);
      if (popped) begin
        o_pop_channel <= CHANNEL_W'(popped_queue);
      end
    end
  end

  // Busy covers every change that needs no input. Commands, offer takes, pipeline reads and
  // freed cells are requests, which the power manager serves in their own cycle.
  assign o_busy = !init_done_r || cmd_busy || rel_busy || node_busy || rec_busy || ctrl_busy ||
      o_pop_valid || free_r;

  assign o_freed_total = freed_total_r;

`ifndef SYNTHESIS
  // shadow state for the checks
  logic [NUM_ELEMS-1:0] listed_r;
  logic [NUM_GAP_RECORDS-1:0] rec_taken_r;
  logic [NUM_CTRL_ELEMS-1:0] ctrl_taken_r;
  int listed_count_r;
  int rec_allocated_r;
  int ctrl_allocated_r;
  logic [CELL_COUNT_W-1:0] reserved_r[NUM_CHANNELS];
  logic [CELL_COUNT_W-1:0] reserved_total_r;
  logic [CELL_COUNT_W-1:0] freed_r[NUM_CHANNELS];
  int rec_freed;
  int ctrl_freed;

  assign rec_freed  = int'(cmd_rec_free) + int'(rel_rec_free);
  assign ctrl_freed = int'(rel_ctrl_free);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int elem = 0; elem < NUM_ELEMS; elem++) begin
        listed_r[elem] <= 1'b0;
      end
      rec_taken_r      <= '0;
      ctrl_taken_r     <= '0;
      listed_count_r   <= 0;
      rec_allocated_r  <= 0;
      ctrl_allocated_r <= 0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        reserved_r[channel] <= '0;
      end
      reserved_total_r <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        freed_r[channel] <= '0;
      end
    end else begin
      if (i_free_valid) begin
        freed_r[i_free.channel] <= freed_r[i_free.channel] + CELL_COUNT_W'(i_free.cells);
      end
      if (linked) listed_r[linked_elem] <= 1'b1;
      if (popped) listed_r[popped_elem] <= 1'b0;
      listed_count_r <= listed_count_r + int'(listed_delta) - int'(popped);
      if (i_rec_take) rec_taken_r[o_rec] <= 1'b1;
      if (cmd_rec_free) rec_taken_r[cmd_rec_free_index] <= 1'b0;
      if (rel_rec_free) rec_taken_r[rel_rec_free_index] <= 1'b0;
      if (i_ctrl_take) ctrl_taken_r[o_ctrl] <= 1'b1;
      if (i_ctrl_second_take) ctrl_taken_r[o_ctrl_second] <= 1'b1;
      if (rel_ctrl_free) ctrl_taken_r[rel_ctrl_free_index] <= 1'b0;
      rec_allocated_r <= rec_allocated_r + int'(i_rec_take) - rec_freed;
      ctrl_allocated_r <= ctrl_allocated_r + int'(i_ctrl_take) + int'(i_ctrl_second_take) -
          ctrl_freed;
      if (cmd_done) begin
        reserved_r[cmd_channel] <= reserved_r[cmd_channel] + cmd_cells;
        reserved_total_r <= reserved_total_r + cmd_cells;
      end
    end
  end

  // with no request and nothing in flight the unit keeps its state
  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!o_busy && !i_cmd_valid && !i_rec_take && !i_ctrl_take && !i_rd_valid && !i_free_valid) |=>
        $stable(
        {init_done_r, fresh_r, freed_total_r, o_pop_valid, o_pop_channel, free_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_records_conserved;
    @(posedge i_clk) disable iff (!i_rst_n)
    (int'(o_free_records) + rec_allocated_r) == NUM_GAP_RECORDS;
  endproperty
  a_records_conserved :
  assert property (p_records_conserved);

  property p_ctrl_conserved;
    @(posedge i_clk) disable iff (!i_rst_n)
    (int'(ctrl_free_count) + ctrl_allocated_r) == NUM_CTRL_ELEMS;
  endproperty
  a_ctrl_conserved :
  assert property (p_ctrl_conserved);

  property p_second_ctrl_take;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_ctrl_second_take |-> i_ctrl_take && o_ctrl_second_valid;
  endproperty
  a_second_ctrl_take :
  assert property (p_second_ctrl_take);

  property p_nodes_conserved;
    @(posedge i_clk) disable iff (!i_rst_n)
    ((int'(ANCHOR_BASE) - int'(fresh_r)) + int'(recycled_count) + listed_count_r + NUM_QUEUES) ==
        NUM_NODES;
  endproperty
  a_nodes_conserved :
  assert property (p_nodes_conserved);

  property p_link_once;
    @(posedge i_clk) disable iff (!i_rst_n) linked |-> !listed_r[linked_elem];
  endproperty
  a_link_once :
  assert property (p_link_once);

  property p_pop_once;
    @(posedge i_clk) disable iff (!i_rst_n)
    popped |-> listed_r[popped_elem] && !(linked && (linked_elem == popped_elem));
  endproperty
  a_pop_once :
  assert property (p_pop_once);

  property p_link_record_taken;
    @(posedge i_clk) disable iff (!i_rst_n)
    (linked && (linked_kind == ELEM_GAP)) |-> rec_taken_r[GAP_REC_W'(linked_elem - ELEM_GAP_BASE)];
  endproperty
  a_link_record_taken :
  assert property (p_link_record_taken);

  property p_link_ctrl_taken;
    @(posedge i_clk) disable iff (!i_rst_n)
    (linked && (linked_kind == ELEM_CTRL)) |-> ctrl_taken_r[CTRL_W'(linked_elem - ELEM_CTRL_BASE)];
  endproperty
  a_link_ctrl_taken :
  assert property (p_link_ctrl_taken);

  property p_node_available;
    @(posedge i_clk) disable iff (!i_rst_n) node_take |-> node_valid;
  endproperty
  a_node_available :
  assert property (p_node_available);

  // the pipeline's read sees every free before its cycle
  logic [CELL_COUNT_W-1:0] shadow_rd_freed;
  assign shadow_rd_freed = freed_r[i_rd_channel];

  property p_freed_copy;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |=> (o_freed_cells == $past(
        shadow_rd_freed
    ));
  endproperty
  a_freed_copy :
  assert property (p_freed_copy);

  // reserved minus freed never goes negative, per channel and in total
  logic [CELL_COUNT_W-1:0] held_after_free;
  logic [CELL_COUNT_W-1:0] total_after_free;
  assign held_after_free = reserved_r[i_free.channel] - freed_r[i_free.channel] -
      CELL_COUNT_W'(i_free.cells);
  assign total_after_free = reserved_total_r - freed_total_r - CELL_COUNT_W'(i_free.cells);

  property p_free_reserved;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> !held_after_free[CELL_COUNT_W-1] && !total_after_free[CELL_COUNT_W-1];
  endproperty
  a_free_reserved :
  assert property (p_free_reserved);

  property p_free_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> init_done_r;
  endproperty
  a_free_in_init :
  assert property (p_free_in_init);

  property p_rel_kind;
    @(posedge i_clk) disable iff (!i_rst_n) o_rel_valid |-> (o_rel.elem_kind != ELEM_NONE);
  endproperty
  a_rel_kind :
  assert property (p_rel_kind);

  // every channel pop is reported with its release entry
  property p_pop_reported;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_pop_valid == o_rel_valid) && (!o_pop_valid || (o_pop_channel == o_rel.channel));
  endproperty
  a_pop_reported :
  assert property (p_pop_reported);

  property p_no_offer_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_rec_valid && !o_ctrl_valid && o_stall;
  endproperty
  a_no_offer_in_init :
  assert property (p_no_offer_in_init);
`endif

endmodule
