module dfh_gap_rel
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // initialization walk over the queues
    input logic                 i_init_wr,
    input logic [CHANNEL_W-1:0] i_init_channel,

    // channel group clocks
    input  logic                  i_test_mode,
    input  logic                  i_group_gating,
    output logic [NUM_GROUPS-1:0] o_group_clk_en,
    output logic                  o_busy,

    // appends and classes from the command side
    input logic                                      i_wake,
    input logic      [     QUEUE_W-1:0]              i_wake_queue,
    input gap_link_t                                 i_wake_link,
    input logic      [      NODE_W-1:0]              i_wake_anchor,
    input logic      [    APPEND_W-1:0]              i_wake_pops,
    input logic      [    APPEND_W-1:0]              i_wake_appends,
    input logic      [    APPEND_W-1:0]              i_discard_appends,
    input logic      [NUM_CHANNELS-1:0][CLASS_W-1:0] i_class,

    // pop counts read by the pipeline, data one cycle after the address
    input  logic                 i_rd_valid,
    input  logic [CHANNEL_W-1:0] i_rd_channel,
    output logic [ APPEND_W-1:0] o_rd_pops,

    // link ram read port, data one cycle later
    output logic                   o_link_rd,
    output logic      [NODE_W-1:0] o_link_rd_node,
    input  gap_link_t              i_link_rd_data,

    // contents and delivery fields, data one cycle later
    output logic                         o_content_rd,
    output logic         [GAP_REC_W-1:0] o_rec_content_index,
    output logic         [   CTRL_W-1:0] o_ctrl_content_index,
    input  elem_record_t                 i_rec_content,
    input  elem_record_t                 i_ctrl_content,
    output logic                         o_dest_rd,
    output logic         [CHANNEL_W-1:0] o_dest_channel,
    input  gap_dest_t                    i_dest,

    // pool returns
    output logic                 o_node_free,
    output logic [   NODE_W-1:0] o_node_free_node,
    output logic                 o_rec_free,
    output logic [GAP_REC_W-1:0] o_rec_free_index,
    output logic                 o_ctrl_free,
    output logic [   CTRL_W-1:0] o_ctrl_free_index,

    // written bits in dfh_buf
    output logic [CELL_W-1:0] o_written_cell,
    input  logic              i_written,

    // dequeue requests to dfh_buf
    output logic              o_deq_valid,
    input  logic              i_deq_ready,
    output logic [CELL_W-1:0] o_deq_cell,
    output logic              o_deq_discard,

    // release entries to dfh_out
    output logic                          o_rel_valid,
    output rel_entry_t                    o_rel,
    input  logic       [ NUM_CLASSES-1:0] i_rel_room,
    input  logic       [NUM_CHANNELS-1:0] i_direct_busy,

    // pops, for the checks
    output logic               o_popped,
    output logic [QUEUE_W-1:0] o_popped_queue,
    output logic [ ELEM_W-1:0] o_popped_elem
);

  localparam int DEQ_W = CELL_W + 1;
  localparam int HEAD_W = $bits(gap_head_t);
  localparam int GROUP_STATE_W = 6 * CHANNELS_PER_GROUP;

  // per-queue flags that feed the picks
  logic [NUM_QUEUES-1:0] head_valid_r;
  logic [NUM_QUEUES-1:0] head_held_r;
  logic [NUM_QUEUES-1:0] head_written_r;
  logic [NUM_QUEUES-1:0] head_fetched_r;
  logic [NUM_QUEUES-1:0] wake_r;
  logic [NUM_QUEUES-1:0] fetching_r;
  logic [NUM_QUEUES-1:0] head_valid_nxt;
  logic [NUM_QUEUES-1:0] head_held_nxt;
  logic [NUM_QUEUES-1:0] head_written_nxt;
  logic [NUM_QUEUES-1:0] head_fetched_nxt;
  logic [NUM_QUEUES-1:0] wake_nxt;
  logic [NUM_QUEUES-1:0] fetching_nxt;
  logic [NUM_GROUPS-1:0] group_write;
  logic [NUM_GROUPS-1:0] group_clk;
  logic [NUM_GROUPS-1:0][GROUP_STATE_W-1:0] group_state_nxt;
  logic [NUM_GROUPS-1:0][GROUP_STATE_W-1:0] group_state_r;

  // append count written by the command side in the cycle before
  logic append_wr_r;
  logic [QUEUE_W-1:0] append_wr_queue_r;
  logic [APPEND_W-1:0] append_wr_count_r;

  // fetch stages
  logic [QUEUE_W-1:0] fetch_ptr_r;
  logic fetch_pick_valid;
  logic [QUEUE_W-1:0] fetch_pick;
  logic f1_valid_r;
  logic [QUEUE_W-1:0] f1_queue_r;
  logic f1_discard;
  logic [NODE_W-1:0] f1_anchor_rd;
  logic [APPEND_W-1:0] f1_pops_rd;
  logic [NODE_W-1:0] f1_anchor;
  logic [APPEND_W-1:0] f1_pops;
  logic [APPEND_W-1:0] f1_appends_rd;
  logic [APPEND_W-1:0] f1_appends;
  logic f1_nonempty;
  logic f1_read;
  logic f1_drop;
  logic f2_valid_r;
  logic [QUEUE_W-1:0] f2_queue_r;
  logic [NODE_W-1:0] f2_anchor_r;
  logic [APPEND_W-1:0] f2_pops_r;
  gap_head_t f2_head;
  logic f2_held;

  // head taken straight from an append to an empty queue
  logic install;
  gap_head_t install_head;
  logic install_valid_r;
  logic [QUEUE_W-1:0] install_queue_r;
  logic [CELL_W-1:0] install_cell_r;

  // written poll
  logic [QUEUE_W-1:0] poll_ptr_r;
  logic poll_pick_valid;
  logic [QUEUE_W-1:0] poll_pick;
  logic poll_valid_r;
  logic [QUEUE_W-1:0] poll_queue_r;
  logic poll_fetched_r;
  logic [CELL_W-1:0] poll_installed_cell;
  logic [CELL_W-1:0] poll_fetched_cell;
  logic [CELL_W-1:0] poll_cell;

  // class picks and the candidate
  logic [NUM_CHANNELS-1:0] ready;
  logic [NUM_CLASSES-1:0][NUM_CHANNELS-1:0] class_request;
  logic [NUM_CLASSES-1:0][CHANNEL_W-1:0] class_ptr_r;
  logic [NUM_CLASSES-1:0] class_pick_valid;
  logic [NUM_CLASSES-1:0][CHANNEL_W-1:0] class_pick;
  logic pick_valid;
  logic [CLASS_W-1:0] pick_class;
  logic [CHANNEL_W-1:0] pick_channel;
  logic cand_valid_r;
  logic [CHANNEL_W-1:0] cand_channel_r;
  logic [CLASS_W-1:0] cand_class_r;
  logic cand_fetched_r;
  gap_head_t cand_installed_head;
  gap_head_t cand_fetched_head;
  gap_head_t cand_head;
  logic [APPEND_W-1:0] cand_appends_rd;
  logic [APPEND_W-1:0] cand_appends;

  // issue
  logic class_ok;
  logic channel_issue;
  logic discard_ready;
  logic discard_turn;
  logic last_discard_r;
  logic pop;
  logic [QUEUE_W-1:0] pop_queue;
  gap_head_t pop_head;
  elem_kind_e pop_kind;
  logic [APPEND_W-1:0] pop_appends;
  logic [APPEND_W-1:0] pop_count_nxt;
  logic refetch;
  logic deq_push;
  logic deq_room;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEQ_DEPTH+1)-1:0] deq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // pipeline reads
  logic [APPEND_W-1:0] pipeline_pops;
  logic rd_in_init_r;

  // discard queue, in flops
  gap_head_t discard_head_r;
  logic [NODE_W-1:0] discard_anchor_r;
  logic [APPEND_W-1:0] discard_pops_r;
  logic channel_wake;

  // release entry register
  logic rel_valid_r;
  elem_kind_e rel_kind_r;
  logic [CELL_W-1:0] rel_cell_r;
  logic [CHANNEL_W-1:0] rel_channel_r;
  logic [CLASS_W-1:0] rel_class_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      append_wr_r <= 1'b0;
    end else begin
      append_wr_r <= i_wake;
    end
  end

  always_ff @(posedge i_clk) begin
    append_wr_queue_r <= i_wake_queue;
    append_wr_count_r <= i_wake_appends;
  end

  // fetch pick, queues with news and no head
  dfh_gap_pick #(
      .WIDTH(NUM_QUEUES)
  ) u_fetch_pick (
      .i_request(wake_r & ~head_valid_r & ~fetching_r),
      .i_start  (fetch_ptr_r),
      .o_valid  (fetch_pick_valid),
      .o_index  (fetch_pick)
  );

  // anchor, pop count and append count of the picked channel, read in f0
  assign channel_wake = i_wake && !i_wake_queue[QUEUE_W-1];

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(NODE_W)
  ) u_anchor_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (channel_issue || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : cand_channel_r),
      .i_wr_data (i_init_wr ? ANCHOR_BASE + NODE_W'(i_init_channel) : pop_head.link.node),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && fetch_pick_valid),
      .i_rd_addr (CHANNEL_W'(fetch_pick)),
      .o_rd_data (f1_anchor_rd)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(APPEND_W)
  ) u_fetch_pops_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (channel_issue || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : cand_channel_r),
      .i_wr_data (i_init_wr ? '0 : pop_count_nxt),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && fetch_pick_valid),
      .i_rd_addr (CHANNEL_W'(fetch_pick)),
      .o_rd_data (f1_pops_rd)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(APPEND_W)
  ) u_fetch_appends_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (channel_wake || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : CHANNEL_W'(i_wake_queue)),
      .i_wr_data (i_init_wr ? '0 : i_wake_appends),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && fetch_pick_valid),
      .i_rd_addr (CHANNEL_W'(fetch_pick)),
      .o_rd_data (f1_appends_rd)
  );

  // the discard queue's own anchor and pop count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_anchor_r <= ANCHOR_BASE + NODE_W'(DISCARD_QUEUE);
      discard_pops_r   <= '0;
    end else if (discard_turn) begin
      discard_anchor_r <= pop_head.link.node;
      discard_pops_r   <= pop_count_nxt;
    end
  end

  assign f1_discard = (f1_queue_r == DISCARD_QUEUE);
  assign f1_anchor = f1_discard ? discard_anchor_r : f1_anchor_rd;
  assign f1_pops = f1_discard ? discard_pops_r : f1_pops_rd;

  // An append written in the f0 cycle is taken from its register, so f1 sees exactly the counts
  // written before it. One written in the f1 cycle is not seen, since its link is still being
  // written; its wake brings the queue back.
  always_comb begin
    f1_appends = f1_appends_rd;
    if (append_wr_r && (append_wr_queue_r == f1_queue_r)) f1_appends = append_wr_count_r;
    if (f1_discard) f1_appends = i_discard_appends;
  end

  // f1, the anchor link is read only while pops are below appends
  assign f1_nonempty = (f1_pops != f1_appends);
  assign f1_read = f1_valid_r && f1_nonempty;
  assign f1_drop = f1_read && refetch;
  assign f2_held = (elem_kind_of(i_link_rd_data.elem) == ELEM_HELD);
  assign f2_head = '{anchor: f2_anchor_r, link: i_link_rd_data, pops: f2_pops_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_ptr_r <= '0;
      f1_valid_r  <= 1'b0;
      f1_queue_r  <= '0;
      f2_valid_r  <= 1'b0;
      f2_queue_r  <= '0;
      f2_anchor_r <= '0;
      f2_pops_r   <= '0;
    end else begin
      f1_valid_r <= fetch_pick_valid;
      if (fetch_pick_valid) begin
        f1_queue_r  <= fetch_pick;
        fetch_ptr_r <= (fetch_pick == DISCARD_QUEUE) ? '0 : fetch_pick + 1'b1;
      end
      f2_valid_r <= refetch || (f1_read && !f1_drop);
      if (refetch) begin
        f2_queue_r  <= pop_queue;
        f2_anchor_r <= pop_head.link.node;
        f2_pops_r   <= pop_count_nxt;
      end else if (f1_read) begin
        f2_queue_r  <= f1_queue_r;
        f2_anchor_r <= f1_anchor;
        f2_pops_r   <= f1_pops;
      end
    end
  end

  // An append to an idle queue links its element behind the anchor, so that link is the new
  // head. Taking it here skips the fetch and its link read. An idle queue has no head, no fetch
  // and no wake, and then its pops equal its appends.
  assign install = i_wake && !head_valid_r[i_wake_queue] && !fetching_r[i_wake_queue] &&
      !wake_r[i_wake_queue];
  assign install_head = '{anchor: i_wake_anchor, link: i_wake_link, pops: i_wake_pops};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      install_valid_r <= 1'b0;
      install_queue_r <= '0;
      install_cell_r  <= '0;
    end else begin
      install_valid_r <= install && (elem_kind_of(i_wake_link.elem) == ELEM_HELD);
      if (install) begin
        install_queue_r <= i_wake_queue;
        install_cell_r  <= i_wake_link.elem[CELL_W-1:0];
      end
    end
  end

  // Heads are banked by writer, installs in one table and fetches in the other, since both can
  // land in one cycle. head_fetched_r names the bank that holds a queue's head.
  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(HEAD_W)
  ) u_installed_head_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && install && !i_wake_queue[QUEUE_W-1]),
      .i_wr_addr (CHANNEL_W'(i_wake_queue)),
      .i_wr_data (install_head),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && pick_valid),
      .i_rd_addr (pick_channel),
      .o_rd_data (cand_installed_head)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(HEAD_W)
  ) u_fetched_head_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && f2_valid_r && !f2_queue_r[QUEUE_W-1]),
      .i_wr_addr (CHANNEL_W'(f2_queue_r)),
      .i_wr_data (f2_head),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && pick_valid),
      .i_rd_addr (pick_channel),
      .o_rd_data (cand_fetched_head)
  );

  // first cells of the heads again, for the written poll
  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CELL_W)
  ) u_installed_cell_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && install && !i_wake_queue[QUEUE_W-1]),
      .i_wr_addr (CHANNEL_W'(i_wake_queue)),
      .i_wr_data (i_wake_link.elem[CELL_W-1:0]),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && poll_pick_valid),
      .i_rd_addr (CHANNEL_W'(poll_pick)),
      .o_rd_data (poll_installed_cell)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CELL_W)
  ) u_fetched_cell_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && f2_valid_r && !f2_queue_r[QUEUE_W-1]),
      .i_wr_addr (CHANNEL_W'(f2_queue_r)),
      .i_wr_data (i_link_rd_data.elem[CELL_W-1:0]),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && poll_pick_valid),
      .i_rd_addr (CHANNEL_W'(poll_pick)),
      .o_rd_data (poll_fetched_cell)
  );

  // written poll of held heads, a landing fetch asks first
  dfh_gap_pick #(
      .WIDTH(NUM_QUEUES)
  ) u_poll_pick (
      .i_request(head_valid_r & head_held_r & ~head_written_r),
      .i_start  (poll_ptr_r),
      .o_valid  (poll_pick_valid),
      .o_index  (poll_pick)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      poll_ptr_r     <= '0;
      poll_valid_r   <= 1'b0;
      poll_queue_r   <= '0;
      poll_fetched_r <= 1'b0;
    end else begin
      poll_valid_r <= poll_pick_valid;
      if (poll_pick_valid) begin
        poll_queue_r   <= poll_pick;
        poll_fetched_r <= head_fetched_r[poll_pick];
        poll_ptr_r     <= (poll_pick == DISCARD_QUEUE) ? '0 : poll_pick + 1'b1;
      end
    end
  end

  always_comb begin
    if (poll_queue_r == DISCARD_QUEUE) begin
      poll_cell = discard_head_r.link.elem[CELL_W-1:0];
    end else if (poll_fetched_r) begin
      poll_cell = poll_fetched_cell;
    end else begin
      poll_cell = poll_installed_cell;
    end
  end

  // written check, a landing fetch first, then an installed head, then the poll
  assign o_written_cell = f2_valid_r ? i_link_rd_data.elem[CELL_W-1:0] :
      install_valid_r ? install_cell_r : poll_cell;

  // class picks, leaving out the candidate so that a channel can pop every cycle
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      ready[channel] = head_valid_r[channel] && (!head_held_r[channel] || head_written_r[channel])
          && !i_direct_busy[channel];
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        class_request[class_index][channel] = ready[channel] &&
            (i_class[channel] == CLASS_W'(class_index)) &&
            !(cand_valid_r && (cand_channel_r == CHANNEL_W'(channel)));
      end
    end
  end

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    dfh_gap_pick #(
        .WIDTH(NUM_CHANNELS)
    ) u_class_pick (
        .i_request(class_request[class_index]),
        .i_start  (class_ptr_r[class_index]),
        .o_valid  (class_pick_valid[class_index]),
        .o_index  (class_pick[class_index])
    );
  end

  // one candidate, from the highest class with staging room, read while it is picked
  always_comb begin
    pick_valid   = 1'b0;
    pick_class   = '0;
    pick_channel = class_pick[0];
    for (int class_index = NUM_CLASSES - 1; class_index >= 0; class_index--) begin
      if (class_pick_valid[class_index] && i_rel_room[class_index]) begin
        pick_valid   = 1'b1;
        pick_class   = CLASS_W'(class_index);
        pick_channel = class_pick[class_index];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r   <= 1'b0;
      cand_channel_r <= '0;
      cand_class_r   <= '0;
      cand_fetched_r <= 1'b0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_ptr_r[class_index] <= '0;
      end
    end else begin
      cand_valid_r <= pick_valid;
      if (pick_valid) begin
        cand_channel_r <= pick_channel;
        cand_class_r   <= pick_class;
        cand_fetched_r <= head_fetched_r[QUEUE_W'(pick_channel)];
      end
      if (channel_issue) begin
        class_ptr_r[cand_class_r] <= cand_channel_r + 1'b1;
      end
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(APPEND_W)
  ) u_cand_appends_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (channel_wake || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : CHANNEL_W'(i_wake_queue)),
      .i_wr_data (i_init_wr ? '0 : i_wake_appends),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && pick_valid),
      .i_rd_addr (pick_channel),
      .o_rd_data (cand_appends_rd)
  );

  // the candidate sees the append count of the cycle before, like the fetch
  assign cand_head = cand_fetched_r ? cand_fetched_head : cand_installed_head;
  assign cand_appends = (append_wr_r && (append_wr_queue_r == QUEUE_W'(cand_channel_r))) ?
      append_wr_count_r : cand_appends_rd;

  // issue, room and busy checked again in the popping cycle
  assign class_ok = cand_valid_r && i_rel_room[cand_class_r] && !i_direct_busy[cand_channel_r] &&
      head_valid_r[QUEUE_W'(cand_channel_r)] &&
      (!head_held_r[QUEUE_W'(cand_channel_r)] || deq_room);

  // the discard queue takes every other pop when both want one
  assign discard_ready = head_valid_r[DISCARD_QUEUE] &&
      (!head_held_r[DISCARD_QUEUE] || (head_written_r[DISCARD_QUEUE] && deq_room));
  assign discard_turn = discard_ready && (!class_ok || !last_discard_r);
  assign channel_issue = class_ok && !discard_turn;
  assign pop = channel_issue || discard_turn;
  assign pop_queue = discard_turn ? DISCARD_QUEUE : QUEUE_W'(cand_channel_r);
  assign pop_head = discard_turn ? discard_head_r : cand_head;
  assign pop_appends = discard_turn ? i_discard_appends : cand_appends;
  assign pop_kind = elem_kind_of(pop_head.link.elem);
  assign pop_count_nxt = pop_head.pops + 1'b1;

  // the popped element's node becomes the anchor, and its next link is read at once
  assign refetch = pop && (pop_count_nxt != pop_appends);
  assign o_link_rd = refetch || (f1_read && !f1_drop);
  assign o_link_rd_node = refetch ? pop_head.link.node : f1_anchor;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_discard_r <= 1'b0;
    end else if (pop) begin
      last_discard_r <= discard_turn;
    end
  end

  // pop counts read by the pipeline
  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(APPEND_W)
  ) u_pipeline_pops_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (channel_issue || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : cand_channel_r),
      .i_wr_data (i_init_wr ? '0 : pop_count_nxt),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && i_rd_valid),
      .i_rd_addr (i_rd_channel),
      .o_rd_data (pipeline_pops)
  );

  // every count is zero during the walk, whatever the row holds yet
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_in_init_r <= 1'b1;
    end else if (i_rd_valid) begin
      rd_in_init_r <= i_init_wr;
    end
  end

  assign o_rd_pops = rd_in_init_r ? '0 : pipeline_pops;

  // the discard queue's head
  always_ff @(posedge i_clk) begin
    if (f2_valid_r && (f2_queue_r == DISCARD_QUEUE)) begin
      discard_head_r <= f2_head;
    end else if (install && (i_wake_queue == DISCARD_QUEUE)) begin
      discard_head_r <= install_head;
    end
  end

  // per-queue flags, written through the next-state copy
  always_comb begin
    head_valid_nxt   = head_valid_r;
    head_held_nxt    = head_held_r;
    head_written_nxt = head_written_r;
    head_fetched_nxt = head_fetched_r;
    wake_nxt         = wake_r;
    fetching_nxt     = fetching_r;

    // fetch
    if (fetch_pick_valid) begin
      wake_nxt[fetch_pick]     = 1'b0;
      fetching_nxt[fetch_pick] = 1'b1;
    end
    if (f1_valid_r && (!f1_nonempty || f1_drop)) begin
      fetching_nxt[f1_queue_r] = 1'b0;
    end
    if (f1_drop) begin
      wake_nxt[f1_queue_r] = 1'b1;
    end
    if (f2_valid_r) begin
      head_valid_nxt[f2_queue_r]   = 1'b1;
      head_held_nxt[f2_queue_r]    = f2_held;
      head_written_nxt[f2_queue_r] = f2_held && i_written;
      head_fetched_nxt[f2_queue_r] = 1'b1;
      fetching_nxt[f2_queue_r]     = 1'b0;
    end else if (install_valid_r) begin
      if (i_written && head_valid_r[install_queue_r]) begin
        head_written_nxt[install_queue_r] = 1'b1;
      end
    end else if (poll_valid_r && i_written && head_valid_r[poll_queue_r]) begin
      head_written_nxt[poll_queue_r] = 1'b1;
    end

    // pop
    if (pop) begin
      head_valid_nxt[pop_queue]   = 1'b0;
      head_written_nxt[pop_queue] = 1'b0;
      if (refetch) begin
        fetching_nxt[pop_queue] = 1'b1;
      end else begin
        wake_nxt[pop_queue] = 1'b1;
      end
    end

    // new appends from the command side
    if (install) begin
      head_valid_nxt[i_wake_queue]   = 1'b1;
      head_held_nxt[i_wake_queue]    = (elem_kind_of(i_wake_link.elem) == ELEM_HELD);
      head_written_nxt[i_wake_queue] = 1'b0;
      head_fetched_nxt[i_wake_queue] = 1'b0;
    end else if (i_wake) begin
      wake_nxt[i_wake_queue] = 1'b1;
    end
  end

  // groups touched in this cycle, a superset of the entries that change
  always_comb begin
    group_write = '0;
    group_write = group_write | group_hit(fetch_pick_valid, fetch_pick);
    group_write = group_write | group_hit(f1_valid_r, f1_queue_r);
    group_write = group_write | group_hit(f2_valid_r, f2_queue_r);
    group_write = group_write | group_hit(install_valid_r, install_queue_r);
    group_write = group_write | group_hit(poll_valid_r, poll_queue_r);
    group_write = group_write | group_hit(pop, pop_queue);
    group_write = group_write | group_hit(i_wake, i_wake_queue);
  end

  dfh_group_gate #(
      .STATE_W(GROUP_STATE_W)
  ) u_group_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_gating   (i_group_gating),
      .i_write    (group_write),
      .o_clk_en   (o_group_clk_en),
      .o_clk      (group_clk),
      .i_state_nxt(group_state_nxt),
      .i_state_r  (group_state_r)
  );

  // the discard queue stays on the unit clock
  logic [5:0] discard_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_flags_r <= '0;
    end else begin
      discard_flags_r <= {
        head_valid_nxt[DISCARD_QUEUE],
        head_held_nxt[DISCARD_QUEUE],
        head_written_nxt[DISCARD_QUEUE],
        head_fetched_nxt[DISCARD_QUEUE],
        wake_nxt[DISCARD_QUEUE],
        fetching_nxt[DISCARD_QUEUE]
      };
    end
  end

  assign head_valid_r[DISCARD_QUEUE] = discard_flags_r[5];
  assign head_held_r[DISCARD_QUEUE] = discard_flags_r[4];
  assign head_written_r[DISCARD_QUEUE] = discard_flags_r[3];
  assign head_fetched_r[DISCARD_QUEUE] = discard_flags_r[2];
  assign wake_r[DISCARD_QUEUE] = discard_flags_r[1];
  assign fetching_r[DISCARD_QUEUE] = discard_flags_r[0];

  // channel queues, one gated clock per group
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int BASE = group * CHANNELS_PER_GROUP;

    logic [CHANNELS_PER_GROUP-1:0] head_valid_group_r;
    logic [CHANNELS_PER_GROUP-1:0] head_held_group_r;
    logic [CHANNELS_PER_GROUP-1:0] head_written_group_r;
    logic [CHANNELS_PER_GROUP-1:0] head_fetched_group_r;
    logic [CHANNELS_PER_GROUP-1:0] wake_group_r;
    logic [CHANNELS_PER_GROUP-1:0] fetching_group_r;

    always_ff @(posedge group_clk[group]) begin
      if (!i_rst_n) begin
        head_valid_group_r   <= '0;
        head_held_group_r    <= '0;
        head_written_group_r <= '0;
        head_fetched_group_r <= '0;
        wake_group_r         <= '0;
        fetching_group_r     <= '0;
      end else begin
        head_valid_group_r   <= head_valid_nxt[BASE+:CHANNELS_PER_GROUP];
        head_held_group_r    <= head_held_nxt[BASE+:CHANNELS_PER_GROUP];
        head_written_group_r <= head_written_nxt[BASE+:CHANNELS_PER_GROUP];
        head_fetched_group_r <= head_fetched_nxt[BASE+:CHANNELS_PER_GROUP];
        wake_group_r         <= wake_nxt[BASE+:CHANNELS_PER_GROUP];
        fetching_group_r     <= fetching_nxt[BASE+:CHANNELS_PER_GROUP];
      end
    end

    assign head_valid_r[BASE+:CHANNELS_PER_GROUP] = head_valid_group_r;
    assign head_held_r[BASE+:CHANNELS_PER_GROUP] = head_held_group_r;
    assign head_written_r[BASE+:CHANNELS_PER_GROUP] = head_written_group_r;
    assign head_fetched_r[BASE+:CHANNELS_PER_GROUP] = head_fetched_group_r;
    assign wake_r[BASE+:CHANNELS_PER_GROUP] = wake_group_r;
    assign fetching_r[BASE+:CHANNELS_PER_GROUP] = fetching_group_r;

    assign group_state_nxt[group] = {
      head_valid_nxt[BASE+:CHANNELS_PER_GROUP],
      head_held_nxt[BASE+:CHANNELS_PER_GROUP],
      head_written_nxt[BASE+:CHANNELS_PER_GROUP],
      head_fetched_nxt[BASE+:CHANNELS_PER_GROUP],
      wake_nxt[BASE+:CHANNELS_PER_GROUP],
      fetching_nxt[BASE+:CHANNELS_PER_GROUP]
    };
    assign group_state_r[group] = {
      head_valid_group_r,
      head_held_group_r,
      head_written_group_r,
      head_fetched_group_r,
      wake_group_r,
      fetching_group_r
    };
  end

  // returns of the popped element and the old anchor node
  assign o_node_free = pop;
  assign o_node_free_node = pop_head.anchor;
  assign o_rec_free = pop && (pop_kind == ELEM_GAP);
  assign o_rec_free_index = GAP_REC_W'(pop_head.link.elem - ELEM_GAP_BASE);
  assign o_ctrl_free = pop && (pop_kind == ELEM_CTRL);
  assign o_ctrl_free_index = CTRL_W'(pop_head.link.elem - ELEM_CTRL_BASE);

  // dequeue requests wait in a short fifo, the release entry leaves in the next cycle
  assign deq_push = pop && (pop_kind == ELEM_HELD);

  dfh_fifo #(
      .WIDTH(DEQ_W),
      .DEPTH(DEQ_DEPTH)
  ) u_deq_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(deq_push),
      .o_push_ready(deq_room),
      .i_push_data ({discard_turn, pop_head.link.elem[CELL_W-1:0]}),
      .o_pop_valid (o_deq_valid),
      .i_pop_ready (i_deq_ready),
      .o_pop_data  ({o_deq_discard, o_deq_cell}),
      .o_count     (deq_count)
  );

  assign o_content_rd = channel_issue && (pop_kind != ELEM_HELD);
  assign o_rec_content_index = o_rec_free_index;
  assign o_ctrl_content_index = o_ctrl_free_index;
  assign o_dest_rd = channel_issue;
  assign o_dest_channel = cand_channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_valid_r   <= 1'b0;
      rel_kind_r    <= ELEM_NONE;
      rel_cell_r    <= '0;
      rel_channel_r <= '0;
      rel_class_r   <= '0;
    end else begin
      rel_valid_r <= channel_issue;
      if (channel_issue) begin
        rel_kind_r    <= pop_kind;
        rel_cell_r    <= (pop_kind == ELEM_HELD) ? pop_head.link.elem[CELL_W-1:0] : '0;
        rel_channel_r <= cand_channel_r;
        rel_class_r   <= cand_class_r;
      end
    end
  end

  always_comb begin
    o_rel = '0;
    o_rel.elem_kind = rel_kind_r;
    o_rel.first_cell = rel_cell_r;
    o_rel.channel = rel_channel_r;
    o_rel.class_id = rel_class_r;
    o_rel.dest_stream = i_dest.dest_stream;
    o_rel.dest_ring = i_dest.dest_ring;
    o_rel.ring = i_dest.ring;
    if (rel_kind_r == ELEM_GAP) o_rel.content = i_rec_content;
    if (rel_kind_r == ELEM_CTRL) o_rel.content = i_ctrl_content;
  end

  assign o_rel_valid = rel_valid_r;
  // every state change needs a head, a fetch, a poll, a candidate or an output in flight
  assign o_busy = (|head_valid_r) || (|wake_r) || (|fetching_r) || f1_valid_r || f2_valid_r ||
      install_valid_r || poll_valid_r || cand_valid_r || rel_valid_r || o_deq_valid ||
      append_wr_r;

  assign o_popped = pop;
  assign o_popped_queue = pop_queue;
  assign o_popped_elem = pop_head.link.elem;

`ifndef SYNTHESIS
  // counts as the flops of a single-cycle design would hold them
  logic [APPEND_W-1:0] shadow_appends_r[NUM_QUEUES];
  logic [APPEND_W-1:0] shadow_pops_r[NUM_QUEUES];
  logic [APPEND_W-1:0] pop_backlog;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < NUM_QUEUES; queue++) begin
        shadow_appends_r[queue] <= '0;
        shadow_pops_r[queue] <= '0;
      end
    end else begin
      if (i_wake) shadow_appends_r[i_wake_queue] <= i_wake_appends;
      if (pop) shadow_pops_r[pop_queue] <= pop_count_nxt;
    end
  end

  assign pop_backlog = shadow_appends_r[pop_queue] - shadow_pops_r[pop_queue];

  property p_pop_below_appends;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> (pop_backlog != '0) && !pop_backlog[APPEND_W-1];
  endproperty
  a_pop_below_appends :
  assert property (p_pop_below_appends);

  // the counts a pop uses are the ones written before its cycle, never later or earlier
  property p_pop_counts;
    @(posedge i_clk) disable iff (!i_rst_n)
    pop |-> (pop_head.pops == shadow_pops_r[pop_queue]) &&
        (pop_appends == shadow_appends_r[pop_queue]);
  endproperty
  a_pop_counts :
  assert property (p_pop_counts);

  property p_fetch_counts;
    @(posedge i_clk) disable iff (!i_rst_n)
    f1_valid_r |-> (f1_pops == shadow_pops_r[f1_queue_r]) &&
        (f1_appends == shadow_appends_r[f1_queue_r]);
  endproperty
  a_fetch_counts :
  assert property (p_fetch_counts);

  property p_install_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
    install |-> (shadow_pops_r[i_wake_queue] == shadow_appends_r[i_wake_queue]) &&
        (i_wake_pops == shadow_pops_r[i_wake_queue]);
  endproperty
  a_install_idle :
  assert property (p_install_idle);

  logic [APPEND_W-1:0] shadow_rd_pops;
  assign shadow_rd_pops = shadow_pops_r[QUEUE_W'(i_rd_channel)];

  property p_pipeline_pops;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |=> (o_rd_pops == $past(
        shadow_rd_pops
    ));
  endproperty
  a_pipeline_pops :
  assert property (p_pipeline_pops);

  property p_pop_written;
    @(posedge i_clk) disable iff (!i_rst_n)
    (pop && (pop_kind == ELEM_HELD)) |-> head_written_r[pop_queue];
  endproperty
  a_pop_written :
  assert property (p_pop_written);

  property p_pop_not_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
    channel_issue |-> !i_direct_busy[cand_channel_r] && i_rel_room[cand_class_r];
  endproperty
  a_pop_not_busy :
  assert property (p_pop_not_busy);

  property p_fetch_no_head;
    @(posedge i_clk) disable iff (!i_rst_n) f2_valid_r |-> !head_valid_r[f2_queue_r];
  endproperty
  a_fetch_no_head :
  assert property (p_fetch_no_head);

  property p_deq_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_deq_valid && !i_deq_ready) |=> o_deq_valid && $stable(
        o_deq_cell
    ) && $stable(
        o_deq_discard
    );
  endproperty
  a_deq_stable :
  assert property (p_deq_stable);

  property p_install_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
    install |-> !(f2_valid_r && (f2_queue_r == i_wake_queue)) && !(pop && (pop_queue == i_wake_queue));
  endproperty
  a_install_alone :
  assert property (p_install_alone);

  property p_no_traffic_in_init;
    @(posedge i_clk) disable iff (!i_rst_n) i_init_wr |-> !i_wake && !pop && !fetch_pick_valid;
  endproperty
  a_no_traffic_in_init :
  assert property (p_no_traffic_in_init);

  // an idle engine with no append keeps its state
  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_wake) |=> $stable(
        {head_valid_r, head_held_r, head_written_r, head_fetched_r, wake_r, fetching_r}
    ) && $stable(
        {fetch_ptr_r, f1_valid_r, f1_queue_r, f2_valid_r, f2_queue_r, poll_ptr_r, poll_valid_r}
    ) && $stable(
        {poll_queue_r, install_valid_r, install_queue_r, install_cell_r, class_ptr_r, cand_valid_r}
    ) && $stable(
        {last_discard_r, rel_valid_r, rel_kind_r, rel_cell_r, rel_channel_r, rel_class_r}
    ) && $stable(
        o_deq_valid
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_deq_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) deq_push |-> deq_room;
  endproperty
  a_deq_push_room :
  assert property (p_deq_push_room);
`endif

endmodule
