module dfh_gap_cmd
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // initialization walk over the channel queues
    input logic                 i_init_wr,
    input logic [CHANNEL_W-1:0] i_init_channel,

    // channel group clocks
    input  logic                  i_test_mode,
    input  logic                  i_group_gating,
    output logic [NUM_GROUPS-1:0] o_group_clk_en,
    output logic [NUM_GROUPS-1:0] o_cmd_groups,
    output logic                  o_busy,

    // commands from the channel pipeline
    input  logic     i_cmd_valid,
    input  gap_cmd_t i_cmd,
    output logic     o_stall,

    // node allocation
    input  logic              i_node_valid,
    input  logic [NODE_W-1:0] i_node,
    output logic              o_node_take,

    // link ram write port
    output logic                   o_link_wr,
    output logic      [NODE_W-1:0] o_link_wr_node,
    output gap_link_t              o_link_wr_data,

    // marker and control element contents
    output logic                         o_rec_content_wr,
    output logic         [GAP_REC_W-1:0] o_rec_content_index,
    output logic                         o_ctrl_content_wr,
    output logic         [   CTRL_W-1:0] o_ctrl_content_index,
    output elem_record_t                 o_content,

    // channel delivery fields
    output logic                      o_dest_wr,
    output logic      [CHANNEL_W-1:0] o_dest_channel,
    output gap_dest_t                 o_dest,

    // appends, with what an installed head needs, and classes, for the release engine
    output logic                                      o_wake,
    output logic      [     QUEUE_W-1:0]              o_wake_queue,
    output gap_link_t                                 o_wake_link,
    output logic      [      NODE_W-1:0]              o_wake_anchor,
    output logic      [    APPEND_W-1:0]              o_wake_pops,
    output logic      [    APPEND_W-1:0]              o_wake_appends,
    output logic      [    APPEND_W-1:0]              o_discard_appends,
    output logic      [NUM_CHANNELS-1:0][CLASS_W-1:0] o_class,

    // a gap record closed by a packet or a direct delivery
    output logic                 o_rec_free,
    output logic [GAP_REC_W-1:0] o_rec_free_index,

    // element linked and cells reserved, for the accounting checks
    output logic                          o_linked,
    output elem_kind_e                    o_linked_kind,
    output logic       [      ELEM_W-1:0] o_linked_elem,
    output logic                          o_cmd_done,
    output logic       [   CHANNEL_W-1:0] o_cmd_channel,
    output logic       [CELL_COUNT_W-1:0] o_cmd_cells,
    output logic       [   SEG_COUNT_W:0] o_listed_delta
);

  localparam int CMD_W = $bits(gap_cmd_t);
  localparam int SEG_W = $bits(gap_seg_t);
  localparam int QUEUE_COUNT_W = $clog2(CMD_DEPTH + 4);
  localparam int STALL_LEVEL = CMD_DEPTH - CMD_STALL_FREE;
  localparam int SPLIT_PEND = 8;
  localparam int PEND_COUNT_W = $clog2(SPLIT_PEND + 1);

  typedef struct packed {
    logic [NODE_W-1:0]   tail;
    logic [APPEND_W-1:0] appends;
  } queue_row_t;

  localparam int QUEUE_ROW_W = $bits(queue_row_t);

  // command queue
  logic cmd_valid;
  gap_cmd_t cmd;
  logic cmd_pop;
  logic [QUEUE_COUNT_W-1:0] cmd_count;
  logic queue_busy;
  logic next_cmd_valid;
  // only the channel and the first step's records of the next head are read
  /* verilator lint_off UNUSEDSIGNAL */
  gap_cmd_t next_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  logic stall_r;

  // step in progress
  logic [GAP_UOP_COUNT_W-1:0] step_r;
  logic phase_r;
  gap_uop_t uop;
  logic has_elem;
  logic need_node;
  logic advance;
  logic step_done;
  logic last_step;
  logic first_cycle;
  logic [GAP_REC_W-1:0] record;
  logic [GAP_REC_W-1:0] list_record;
  gap_seg_t own_seg;
  gap_seg_t list_seg;
  logic own_filled;
  logic list_filled;
  logic move;
  gap_seg_t move_run;
  gap_link_t new_link;
  logic marker_close;

  // reads for the step in x next cycle, and the step they were issued for
  /* verilator lint_off UNUSEDSIGNAL */
  gap_uop_t same_uop;
  gap_uop_t following_uop;
  gap_uop_t queued_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHANNEL_W-1:0] rd_channel;
  logic [GAP_REC_W-1:0] rd_record;
  logic [GAP_REC_W-1:0] rd_list_record;
  logic rd_issued_r;
  logic [CHANNEL_W-1:0] rd_channel_r;
  logic [GAP_REC_W-1:0] rd_record_r;
  logic [GAP_REC_W-1:0] rd_list_record_r;
  queue_row_t queue_rd;
  gap_seg_t own_rd;
  gap_seg_t list_rd;

  // channel queue of the step, read, then forwarded
  logic [NODE_W-1:0] tail;
  logic [APPEND_W-1:0] appends;

  // writes of this cycle
  logic seg_wr;
  logic [GAP_REC_W-1:0] seg_wr_index;
  gap_seg_t seg_wr_data;
  logic queue_wr;
  logic discard_wr;
  logic [NODE_W-1:0] queue_wr_tail;
  logic [APPEND_W-1:0] queue_wr_appends;
  logic phase_nxt;
  logic [SEG_COUNT_W:0] listed_delta;

  // second segment writes of splits, held in age order until the port is free
  logic [SPLIT_PEND-1:0] pend_valid_r;
  logic [SPLIT_PEND-1:0][GAP_REC_W-1:0] pend_index_r;
  gap_seg_t [SPLIT_PEND-1:0] pend_data_r;
  logic [SPLIT_PEND-1:0] pend_valid_nxt;
  logic [SPLIT_PEND-1:0][GAP_REC_W-1:0] pend_index_nxt;
  gap_seg_t [SPLIT_PEND-1:0] pend_data_nxt;
  logic [SPLIT_PEND-1:0] pend_keep;
  logic [SPLIT_PEND-1:0] pend_record_hit;
  logic [SPLIT_PEND-1:0] pend_list_hit;
  logic [SPLIT_PEND-1:0] pend_new_hit;
  logic [SPLIT_PEND-1:0] pend_seg_hit;
  logic [SPLIT_PEND-1:0][PEND_COUNT_W-1:0] pend_before;
  logic [PEND_COUNT_W-1:0] pend_kept;
  logic [SPLIT_PEND-1:0][SPLIT_PEND-1:0] pend_pick;
  logic [SPLIT_PEND-1:0][GAP_REC_W-1:0] pend_gather_index;
  gap_seg_t [SPLIT_PEND-1:0] pend_gather_data;
  logic seg_wr_list;
  logic seg_wr_new;
  logic pend_fill;
  gap_seg_t pend_fill_data;
  logic pend_drain;
  logic split_wait;
  logic seg_port_wr;
  logic [GAP_REC_W-1:0] seg_port_index;
  gap_seg_t seg_port_data;

  // writes of the cycle before, forwarded into x
  logic seg_wr_r;
  logic [GAP_REC_W-1:0] seg_wr_index_r;
  gap_seg_t seg_wr_data_r;
  logic queue_wr_r;
  logic [CHANNEL_W-1:0] queue_wr_channel_r;
  queue_row_t queue_wr_data_r;

  // classes and the discard queue in flops
  logic [NUM_CHANNELS-1:0][CLASS_W-1:0] class_r;
  logic [NUM_CHANNELS-1:0][CLASS_W-1:0] class_nxt;
  logic class_wr;
  logic [NUM_GROUPS-1:0] cmd_group_r;
  logic [NUM_GROUPS-1:0] group_clk;
  logic [NODE_W-1:0] discard_tail_r;
  logic [APPEND_W-1:0] discard_append_r;

  dfh_gap_queue #(
      .WIDTH (CMD_W),
      .DEPTH (CMD_DEPTH),
      .BYPASS(1'b1)
  ) u_cmd_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (i_cmd_valid),
      .i_push_data (i_cmd),
      .o_pop_valid (cmd_valid),
      .i_pop       (cmd_pop),
      .o_pop_data  (cmd),
      .o_count     (cmd_count),
      .o_busy      (queue_busy),
      .o_next_valid(next_cmd_valid),
      .o_next_data (next_cmd)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_r <= 1'b1;
    end else begin
      stall_r <= !i_init_done || (32'(cmd_count) + 32'(i_cmd_valid) >= STALL_LEVEL);
    end
  end

  assign o_stall = stall_r;

  // current step
  assign uop = cmd.uops[step_r];
  assign has_elem = (uop.elem_kind != ELEM_NONE);
  assign record = uop.record;
  assign list_record = uop.list_record;
  assign new_link = '{node: i_node, elem: uop.elem};
  assign marker_close = (uop.elem_kind == ELEM_GAP) &&
      (uop.elem == ELEM_GAP_BASE + ELEM_W'(record));
  assign first_cycle = (step_r == '0) && !phase_r;
  assign last_step = (32'(step_r) + 1 >= 32'(cmd.uop_count));

  // Rows read in the cycle before miss that cycle's own write, which is taken from its register,
  // and a split's segment still waiting for the port.
  // The empty test of a segment decides the step's writes, so it is taken from the flags of the
  // sources before their counts are muxed.
  always_comb begin
    own_seg = own_rd;
    list_seg = list_rd;
    own_filled = (own_rd.count != '0);
    list_filled = (list_rd.count != '0);
    for (int entry = 0; entry < SPLIT_PEND; entry++) begin
      pend_record_hit[entry] = (pend_index_r[entry] == record);
      pend_list_hit[entry] = (pend_index_r[entry] == list_record);
      pend_new_hit[entry] = (pend_index_r[entry] == uop.new_record);
      if (pend_valid_r[entry] && pend_record_hit[entry]) begin
        own_seg = pend_data_r[entry];
        own_filled = (pend_data_r[entry].count != '0);
      end
      if (pend_valid_r[entry] && pend_list_hit[entry]) begin
        list_seg = pend_data_r[entry];
        list_filled = (pend_data_r[entry].count != '0);
      end
    end
    if (seg_wr_r && (seg_wr_index_r == record)) begin
      own_seg = seg_wr_data_r;
      own_filled = (seg_wr_data_r.count != '0);
    end
    if (seg_wr_r && (seg_wr_index_r == list_record)) begin
      list_seg = seg_wr_data_r;
      list_filled = (seg_wr_data_r.count != '0);
    end
    tail    = queue_rd.tail;
    appends = queue_rd.appends;
    if (queue_wr_r && (queue_wr_channel_r == cmd.channel)) begin
      tail    = queue_wr_data_r.tail;
      appends = queue_wr_data_r.appends;
    end
  end

  always_comb begin
    need_node = 1'b0;
    if (cmd_valid && (cmd.uop_count != '0) && has_elem) begin
      case (uop.op)
        GOP_APPEND, GOP_PREPEND, GOP_OPEN, GOP_SPLIT: need_node = 1'b1;
        GOP_CLOSE: need_node = !phase_r;
        default: need_node = 1'b0;
      endcase
    end
  end

  // a step that needs a node waits for one, and a split for the port of the one before
  assign split_wait = (cmd.uop_count != '0) && (uop.op == GOP_SPLIT) && pend_valid_r[SPLIT_PEND-1];
  assign advance = cmd_valid && (!need_node || i_node_valid) && !split_wait;
  assign o_node_take = advance && need_node;

  // step effects, at most one segment and one queue write
  always_comb begin
    seg_wr = 1'b0;
    seg_wr_index = record;
    seg_wr_list = 1'b0;
    seg_wr_new = 1'b0;
    seg_wr_data = own_seg;
    queue_wr = 1'b0;
    discard_wr = 1'b0;
    queue_wr_tail = tail;
    queue_wr_appends = appends;
    o_link_wr = 1'b0;
    o_link_wr_node = tail;
    o_link_wr_data = new_link;
    o_rec_free = 1'b0;
    o_rec_free_index = record;
    o_linked = 1'b0;
    step_done = 1'b1;
    phase_nxt = 1'b0;
    listed_delta = '0;
    pend_fill = 1'b0;
    pend_fill_data = own_seg;
    move = 1'b0;
    move_run = '{head: new_link, tail: i_node, count: SEG_COUNT_W'(1)};

    if (advance && (cmd.uop_count != '0)) begin
      case (uop.op)
        GOP_APPEND: begin
          if (has_elem) begin
            o_linked = 1'b1;
            listed_delta = (SEG_COUNT_W + 1)'(1);
            move = 1'b1;
          end
        end

        GOP_PREPEND: begin
          if (has_elem) begin
            o_linked = 1'b1;
            listed_delta = (SEG_COUNT_W + 1)'(1);
            seg_wr = 1'b1;
            seg_wr_data.head = new_link;
            seg_wr_data.count = own_seg.count + 1'b1;
            if (!own_filled) begin
              seg_wr_data.tail = i_node;
            end else begin
              o_link_wr = 1'b1;
              o_link_wr_node = i_node;
              o_link_wr_data = own_seg.head;
            end
          end
        end

        GOP_OPEN: begin
          seg_wr = 1'b1;
          seg_wr_data = '{head: new_link, tail: i_node, count: SEG_COUNT_W'(has_elem)};
          o_linked = has_elem;
          listed_delta = (SEG_COUNT_W + 1)'(has_elem);
        end

        // The old segment moves to the new record now, and the element's own segment waits for
        // the next free cycle of the port, so a split costs one command cycle.
        GOP_SPLIT: begin
          seg_wr = 1'b1;
          seg_wr_index = uop.new_record;
          seg_wr_new = 1'b1;
          seg_wr_data = own_seg;
          pend_fill = 1'b1;
          pend_fill_data = '{head: new_link, tail: i_node, count: SEG_COUNT_W'(has_elem)};
          o_linked = has_elem;
          listed_delta = (SEG_COUNT_W + 1)'(has_elem);
        end

        // element, then segment, two cycles when both move
        GOP_CLOSE: begin
          if (has_elem && !phase_r) begin
            o_linked = 1'b1;
            listed_delta = (SEG_COUNT_W + 1)'(1);
            move = 1'b1;
            if (own_filled) begin
              step_done = 1'b0;
              phase_nxt = 1'b1;
            end
          end else if (own_filled) begin
            move = 1'b1;
            move_run = own_seg;
          end
          if (step_done) begin
            o_rec_free = !marker_close;
          end
        end

        GOP_DISCARD: begin
          if (own_filled) begin
            o_link_wr = 1'b1;
            o_link_wr_node = discard_tail_r;
            o_link_wr_data = own_seg.head;
            discard_wr = 1'b1;
            queue_wr_tail = own_seg.tail;
            queue_wr_appends = discard_append_r + APPEND_W'(own_seg.count);
            seg_wr = 1'b1;
            seg_wr_data.count = '0;
          end
        end

        default: ;
      endcase
    end

    // a run joins the release queue or the tail segment of its list
    if (move) begin
      o_link_wr_data = move_run.head;
      if (uop.to_release) begin
        o_link_wr = 1'b1;
        queue_wr = 1'b1;
        queue_wr_tail = move_run.tail;
        queue_wr_appends = appends + APPEND_W'(move_run.count);
      end else if (!list_filled) begin
        seg_wr = 1'b1;
        seg_wr_index = list_record;
        seg_wr_list = 1'b1;
        seg_wr_new = 1'b0;
        seg_wr_data = move_run;
      end else begin
        o_link_wr = 1'b1;
        o_link_wr_node = list_seg.tail;
        seg_wr = 1'b1;
        seg_wr_index = list_record;
        seg_wr_list = 1'b1;
        seg_wr_new = 1'b0;
        seg_wr_data = list_seg;
        seg_wr_data.tail = move_run.tail;
        seg_wr_data.count = list_seg.count + move_run.count;
      end
    end
  end

  // command done
  assign cmd_pop = advance && step_done && ((cmd.uop_count == '0) || last_step);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      step_r  <= '0;
      phase_r <= 1'b0;
    end else if (advance) begin
      phase_r <= phase_nxt;
      if (cmd_pop) begin
        step_r <= '0;
      end else if (step_done) begin
        step_r <= step_r + 1'b1;
      end
    end
  end

  // read addresses, for the step that x holds next cycle
  assign same_uop = uop;
  assign following_uop = cmd.uops[step_r+1'b1];
  assign queued_uop = next_cmd.uops[0];

  always_comb begin
    if (!cmd_valid || cmd_pop) begin
      rd_channel     = next_cmd.channel;
      rd_record      = queued_uop.record;
      rd_list_record = queued_uop.list_record;
    end else if (advance && step_done) begin
      rd_channel     = cmd.channel;
      rd_record      = following_uop.record;
      rd_list_record = following_uop.list_record;
    end else begin
      rd_channel     = cmd.channel;
      rd_record      = same_uop.record;
      rd_list_record = same_uop.list_record;
    end
  end

  // segment port, the step first, then the oldest waiting split segment
  assign pend_drain = pend_valid_r[0] && !seg_wr;
  assign seg_port_wr = seg_wr || pend_drain;
  assign seg_port_index = seg_wr ? seg_wr_index : pend_index_r[0];
  assign seg_port_data = seg_wr ? seg_wr_data : pend_data_r[0];

  // A waiting write is dropped when a step writes its record, or a later split writes it again,
  // because those started from the forwarded segment. The entries stay packed in age order.
  always_comb begin
    for (int entry = 0; entry < SPLIT_PEND; entry++) begin
      pend_seg_hit[entry] = seg_wr_new ? pend_new_hit[entry] :
          seg_wr_list ? pend_list_hit[entry] : pend_record_hit[entry];
      pend_keep[entry] = pend_valid_r[entry] && !((entry == 0) && pend_drain) &&
          !(seg_wr && pend_seg_hit[entry]) && !(pend_fill && pend_record_hit[entry]);
    end
  end

  // kept entries below each entry
  always_comb begin
    pend_kept = '0;
    for (int entry = 0; entry < SPLIT_PEND; entry++) begin
      pend_before[entry] = pend_kept;
      pend_kept = pend_kept + PEND_COUNT_W'(pend_keep[entry]);
    end
  end

  // Each slot gathers the one kept entry with as many kept below it, with an and-or rather than
  // a chain of muxes, because the keep bits settle late.
  always_comb begin
    for (int slot = 0; slot < SPLIT_PEND; slot++) begin
      pend_gather_index[slot] = '0;
      pend_gather_data[slot]  = '0;
      for (int entry = 0; entry < SPLIT_PEND; entry++) begin
        pend_pick[slot][entry] = (entry >= slot) && pend_keep[entry] &&
            (pend_before[entry] == PEND_COUNT_W'(slot));
        pend_gather_index[slot] = pend_gather_index[slot] |
            ({GAP_REC_W{pend_pick[slot][entry]}} & pend_index_r[entry]);
        pend_gather_data[slot] = pend_gather_data[slot] |
            ({SEG_W{pend_pick[slot][entry]}} & pend_data_r[entry]);
      end
    end
  end

  always_comb begin
    pend_valid_nxt = '0;
    pend_index_nxt = pend_index_r;
    pend_data_nxt  = pend_data_r;
    for (int slot = 0; slot < SPLIT_PEND; slot++) begin
      if (|pend_pick[slot]) begin
        pend_valid_nxt[slot] = 1'b1;
        pend_index_nxt[slot] = pend_gather_index[slot];
        pend_data_nxt[slot]  = pend_gather_data[slot];
      end
      if (pend_fill && (pend_kept == PEND_COUNT_W'(slot))) begin
        pend_valid_nxt[slot] = 1'b1;
        pend_index_nxt[slot] = record;
        pend_data_nxt[slot]  = pend_fill_data;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_valid_r <= '0;
    end else begin
      pend_valid_r <= pend_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_index_r <= pend_index_nxt;
    pend_data_r  <= pend_data_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_issued_r <= 1'b0;
      seg_wr_r    <= 1'b0;
      queue_wr_r  <= 1'b0;
    end else begin
      rd_issued_r <= (cmd_valid && !cmd_pop) || next_cmd_valid;
      seg_wr_r    <= seg_port_wr;
      queue_wr_r  <= queue_wr;
    end
  end

  // The group of the command that x holds next cycle opens the gates of both sides, because a
  // class write or an append decoded from the step arrives too late for the gate latches.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_group_r <= '0;
    end else begin
      cmd_group_r <= group_hit((cmd_valid && !cmd_pop) || next_cmd_valid, QUEUE_W'(rd_channel));
    end
  end

  assign o_cmd_groups = cmd_group_r;

  always_ff @(posedge i_clk) begin
    rd_channel_r       <= rd_channel;
    rd_record_r        <= rd_record;
    rd_list_record_r   <= rd_list_record;
    seg_wr_index_r     <= seg_port_index;
    seg_wr_data_r      <= seg_port_data;
    queue_wr_channel_r <= cmd.channel;
    queue_wr_data_r    <= '{tail: queue_wr_tail, appends: queue_wr_appends};
  end

  // channel queue tails and append counts
  // Ram enables are gated by reset, because the flops behind them are random until the first
  // reset edge.
  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(QUEUE_ROW_W)
  ) u_queue_ram (
      .i_clk(i_clk),
      .i_wr_en(i_rst_n && (queue_wr || i_init_wr)),
      .i_wr_addr(i_init_wr ? i_init_channel : cmd.channel),
      .i_wr_data (i_init_wr ? {ANCHOR_BASE + NODE_W'(i_init_channel), APPEND_W'(0)} :
                              {queue_wr_tail, queue_wr_appends}),
      .i_wr_lanes(1'b1),
      .i_rd_en(i_rst_n),
      .i_rd_addr(rd_channel),
      .o_rd_data(queue_rd)
  );

  // segments, one copy for each record a step reads
  dfh_ram_1r1w #(
      .DEPTH(NUM_GAP_RECORDS),
      .WIDTH(SEG_W)
  ) u_own_seg_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && seg_port_wr),
      .i_wr_addr (seg_port_index),
      .i_wr_data (seg_port_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n),
      .i_rd_addr (rd_record),
      .o_rd_data (own_rd)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_GAP_RECORDS),
      .WIDTH(SEG_W)
  ) u_list_seg_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && seg_port_wr),
      .i_wr_addr (seg_port_index),
      .i_wr_data (seg_port_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n),
      .i_rd_addr (rd_list_record),
      .o_rd_data (list_rd)
  );

  // the discard queue stays in flops
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_tail_r   <= ANCHOR_BASE + NODE_W'(DISCARD_QUEUE);
      discard_append_r <= '0;
    end else if (discard_wr) begin
      discard_tail_r   <= queue_wr_tail;
      discard_append_r <= queue_wr_appends;
    end
  end

  // classes, one gated clock per group
  assign class_wr = advance && first_cycle;

  always_comb begin
    class_nxt = class_r;
    if (class_wr) begin
      class_nxt[cmd.channel] = cmd.class_id;
    end
  end

  dfh_group_gate #(
      .STATE_W(CHANNELS_PER_GROUP * CLASS_W)
  ) u_group_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_gating   (i_group_gating),
      .i_write    (cmd_group_r),
      .o_clk_en   (o_group_clk_en),
      .o_clk      (group_clk),
      .i_state_nxt(class_nxt),
      .i_state_r  (class_r)
  );

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int BASE = group * CHANNELS_PER_GROUP;

    logic [CHANNELS_PER_GROUP-1:0][CLASS_W-1:0] class_group_r;

    always_ff @(posedge group_clk[group]) begin
      if (!i_rst_n) begin
        class_group_r <= '0;
      end else begin
        class_group_r <= class_nxt[BASE+:CHANNELS_PER_GROUP];
      end
    end

    assign class_r[BASE+:CHANNELS_PER_GROUP] = class_group_r;
  end

  // only a queued command or a stall flag that has yet to fall changes state
  assign o_busy = queue_busy || (cmd_count != '0) || stall_r || (|pend_valid_r);

  assign o_class = class_r;
  assign o_wake = queue_wr || discard_wr;
  assign o_wake_queue = discard_wr ? DISCARD_QUEUE : QUEUE_W'(cmd.channel);
  assign o_wake_link = o_link_wr_data;
  assign o_wake_anchor = o_link_wr_node;
  assign o_wake_pops = discard_wr ? discard_append_r : appends;
  assign o_wake_appends = queue_wr_appends;
  assign o_discard_appends = discard_append_r;

  // contents travel with the step that links the element
  assign o_content = uop.content;
  assign o_rec_content_wr = o_linked && (uop.elem_kind == ELEM_GAP);
  assign o_rec_content_index = GAP_REC_W'(uop.elem - ELEM_GAP_BASE);
  assign o_ctrl_content_wr = o_linked && (uop.elem_kind == ELEM_CTRL);
  assign o_ctrl_content_index = CTRL_W'(uop.elem - ELEM_CTRL_BASE);

  assign o_dest_wr = advance && first_cycle;
  assign o_dest_channel = cmd.channel;
  assign o_dest = '{dest_stream: cmd.dest_stream, dest_ring: cmd.dest_ring, ring: cmd.ring};

  assign o_linked_kind = uop.elem_kind;
  assign o_linked_elem = uop.elem;
  assign o_cmd_done = cmd_pop;
  assign o_cmd_channel = cmd.channel;
  assign o_cmd_cells = cmd.cells;
  assign o_listed_delta = listed_delta;

`ifndef SYNTHESIS
  property p_no_command_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> i_init_done;
  endproperty
  a_no_command_in_init :
  assert property (p_no_command_in_init);

  // a count that can exceed the steps of a command is checked against them
  if ((1 << GAP_UOP_COUNT_W) - 1 > GAP_CMD_UOPS) begin : g_uop_count
    property p_uop_count;
      @(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> (32'(i_cmd.uop_count) <= GAP_CMD_UOPS);
    endproperty
    a_uop_count :
    assert property (p_uop_count);
  end

  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_cmd_valid |-> (32'(cmd_count) < CMD_DEPTH);
  endproperty
  a_queue_room :
  assert property (p_queue_room);

  // the step in x was read for in the cycle before
  property p_read_ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
    cmd_valid |-> rd_issued_r && (rd_channel_r == cmd.channel) && (rd_record_r == record) &&
        (rd_list_record_r == list_record);
  endproperty
  a_read_ahead :
  assert property (p_read_ahead);

  // the release engine takes the link written at the old tail as the head of an empty queue
  property p_wake_links_tail;
    @(posedge i_clk) disable iff (!i_rst_n) queue_wr |-> o_link_wr && (o_link_wr_node == tail);
  endproperty
  a_wake_links_tail :
  assert property (p_wake_links_tail);

  property p_no_traffic_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) i_init_wr |-> !cmd_valid;
  endproperty
  a_no_traffic_in_init :
  assert property (p_no_traffic_in_init);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_cmd_valid) |=> $stable(
        {class_r, discard_tail_r, discard_append_r}
    ) && $stable(
        {cmd_count, stall_r, step_r, phase_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_elem_kind;
    @(posedge i_clk) disable iff (!i_rst_n) o_linked |-> (elem_kind_of(
        uop.elem
    ) == uop.elem_kind);
  endproperty
  a_elem_kind :
  assert property (p_elem_kind);

  property p_step_op;
    @(posedge i_clk) disable iff (!i_rst_n)
    (cmd_valid && (cmd.uop_count != '0)) |-> (uop.op inside {GOP_APPEND, GOP_PREPEND, GOP_OPEN,
                                                           GOP_SPLIT, GOP_CLOSE, GOP_DISCARD});
  endproperty
  a_step_op :
  assert property (p_step_op);

  property p_append_has_elem;
    @(posedge i_clk) disable iff (!i_rst_n)
    (cmd_valid && (cmd.uop_count != '0) && (uop.op inside {GOP_APPEND, GOP_PREPEND})) |-> has_elem;
  endproperty
  a_append_has_elem :
  assert property (p_append_has_elem);

  // class and destination are written once, in the first cycle of each command
  logic cmd_started_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_started_r <= 1'b0;
    end else if (advance) begin
      cmd_started_r <= !cmd_pop;
    end
  end

  property p_class_once;
    @(posedge i_clk) disable iff (!i_rst_n) advance |-> (class_wr == !cmd_started_r);
  endproperty
  a_class_once :
  assert property (p_class_once);

  property p_class_open;
    @(posedge i_clk) disable iff (!i_rst_n) class_wr |-> o_group_clk_en[cmd.channel[CHANNEL_W-1-:GROUP_W]];
  endproperty
  a_class_open :
  assert property (p_class_open);

  // appends reach the release side only in the groups that its gates hold open
  property p_wake_group;
    @(posedge i_clk) disable iff (!i_rst_n) queue_wr |-> cmd_group_r[cmd.channel[CHANNEL_W-1-:GROUP_W]];
  endproperty
  a_wake_group :
  assert property (p_wake_group);

  property p_split_records_differ;
    @(posedge i_clk) disable iff (!i_rst_n)
    (cmd_valid && (cmd.uop_count != '0) && (uop.op == GOP_SPLIT)) |-> (uop.new_record != record);
  endproperty
  a_split_records_differ :
  assert property (p_split_records_differ);
`endif

endmodule
