module dfh_gap_rel_queue
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
#(
    parameter  int QUEUES       = NUM_QUEUES,
    parameter  int NODES        = NUM_NODES,
    parameter  int GROUP_SIZE   = CHANNELS_PER_GROUP,
    localparam int CHANNELS     = QUEUES - 1,
    localparam int CHANNEL_BITS = $clog2(CHANNELS),
    localparam int QUEUE_BITS   = CHANNEL_BITS + 1,
    localparam int GROUPS       = CHANNELS / GROUP_SIZE
) (
    input logic i_clk,
    input logic i_rst_n,

    // initialization walk over the queues
    input logic                    i_init_wr,
    input logic [CHANNEL_BITS-1:0] i_init_channel,

    // channel group clocks, with the groups of the commands in progress
    input  logic              i_test_mode,
    input  logic              i_group_gating,
    input  logic [GROUPS-1:0] i_cmd_groups,
    output logic [GROUPS-1:0] o_group_clk_en,
    output logic              o_busy,

    // appends from the command side
    input logic                       i_wake,
    input logic      [QUEUE_BITS-1:0] i_wake_queue,
    input gap_link_t                  i_wake_link,
    input logic      [    NODE_W-1:0] i_wake_anchor,
    input logic      [  APPEND_W-1:0] i_wake_pops,
    input logic      [  APPEND_W-1:0] i_wake_appends,
    input logic      [  APPEND_W-1:0] i_discard_appends,

    // pop counts read by the pipeline, data one cycle after the address
    input  logic                    i_rd_valid,
    input  logic [CHANNEL_BITS-1:0] i_rd_channel,
    output logic [    APPEND_W-1:0] o_rd_pops,

    // link ram read port, data one cycle later
    output logic                   o_link_rd,
    output logic      [NODE_W-1:0] o_link_rd_node,
    input  gap_link_t              i_link_rd_data,

    // written bits in dfh_buf
    output logic [CELL_W-1:0] o_written_cell,
    input  logic              i_written,

    // queue heads for the picks
    output logic [QUEUES-1:0] o_head_valid,
    output logic [QUEUES-1:0] o_head_held,
    output logic [QUEUES-1:0] o_head_written,

    // the picked channel's head is read, and it may pop in the next cycle
    input  logic                    i_head_rd,
    input  logic [CHANNEL_BITS-1:0] i_head_rd_channel,
    output logic                    o_cand_valid,
    output logic [CHANNEL_BITS-1:0] o_cand_channel,

    // pops, of the candidate's queue or of the discard queue
    input  logic      i_pop_channel,
    input  logic      i_pop_discard,
    output gap_head_t o_pop_head
);

  localparam int HEAD_W = $bits(gap_head_t);
  localparam int GROUP_BITS = $clog2(GROUP_SIZE);
  localparam int GROUP_STATE_W = 6 * GROUP_SIZE;
  localparam logic [QUEUE_BITS-1:0] DISCARD = QUEUE_BITS'(CHANNELS);
  localparam int GROUP_INDEX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam logic [NODE_W-1:0] ANCHOR_FIRST = NODE_W'(NODES - QUEUES);
  localparam int RECHECK_SLOTS = 8;
  localparam int RECHECK_SLOT_W = $clog2(RECHECK_SLOTS);
  localparam int RECHECK_TRIES_W = 2;

  function automatic logic [GROUP_INDEX_W-1:0] group_index(logic [CHANNEL_BITS-1:0] channel);
    return GROUP_INDEX_W'(channel >> GROUP_BITS);
  endfunction

  function automatic logic [GROUPS-1:0] group_of(logic valid, logic [QUEUE_BITS-1:0] queue);
    logic [GROUPS-1:0] hit;
    hit = '0;
    if (valid && !queue[QUEUE_BITS-1]) hit[group_index(CHANNEL_BITS'(queue))] = 1'b1;
    return hit;
  endfunction

  // per-queue flags that feed the picks
  logic [QUEUES-1:0] head_valid_r;
  logic [QUEUES-1:0] head_held_r;
  logic [QUEUES-1:0] head_written_r;
  logic [QUEUES-1:0] head_fetched_r;
  logic [QUEUES-1:0] wake_r;
  logic [QUEUES-1:0] fetching_r;
  logic [QUEUES-1:0] head_valid_nxt;
  logic [QUEUES-1:0] head_held_nxt;
  logic [QUEUES-1:0] head_written_nxt;
  logic [QUEUES-1:0] head_fetched_nxt;
  logic [QUEUES-1:0] wake_nxt;
  logic [QUEUES-1:0] fetching_nxt;
  logic [QUEUES-1:0] fetch_request;
  logic [GROUPS-1:0] group_write;
  logic [GROUPS-1:0] group_clk;
  logic [GROUPS-1:0][GROUP_STATE_W-1:0] group_state_nxt;
  logic [GROUPS-1:0][GROUP_STATE_W-1:0] group_state_r;

  // append count written by the command side in the cycle before
  logic append_wr_r;
  logic [QUEUE_BITS-1:0] append_wr_queue_r;
  logic [APPEND_W-1:0] append_wr_count_r;
  logic channel_wake;

  // fetch stages
  logic [QUEUE_BITS-1:0] fetch_ptr_r;
  logic fetch_pick_valid;
  logic [QUEUE_BITS-1:0] fetch_pick;
  logic f1_valid_r;
  logic [QUEUE_BITS-1:0] f1_queue_r;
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
  logic [QUEUE_BITS-1:0] f2_queue_r;
  logic [NODE_W-1:0] f2_anchor_r;
  logic [APPEND_W-1:0] f2_pops_r;
  gap_head_t f2_head;
  logic f2_held;

  // head taken straight from an append to an empty queue
  logic install;
  gap_head_t install_head;
  logic install_valid_r;
  logic [QUEUE_BITS-1:0] install_queue_r;
  logic [CELL_W-1:0] install_cell_r;

  // written poll
  logic [QUEUE_BITS-1:0] poll_ptr_r;
  logic poll_pick_valid;
  logic [QUEUE_BITS-1:0] poll_pick;
  logic poll_valid_r;
  logic [QUEUE_BITS-1:0] poll_queue_r;
  logic poll_fetched_r;
  logic [CELL_W-1:0] poll_installed_cell;
  logic [CELL_W-1:0] poll_fetched_cell;
  logic [CELL_W-1:0] poll_cell;

  // written rechecks of heads that missed their check, in the order they missed
  logic [RECHECK_SLOTS-1:0] recheck_valid_r;
  logic [RECHECK_SLOTS-1:0][QUEUE_BITS-1:0] recheck_queue_r;
  logic [RECHECK_SLOTS-1:0][CELL_W-1:0] recheck_cell_r;
  logic [RECHECK_SLOT_W-1:0] recheck_wr_ptr_r;
  logic [RECHECK_SLOT_W-1:0] recheck_rd_ptr_r;
  logic [RECHECK_TRIES_W-1:0] recheck_tries_r;
  logic recheck_pick_valid;
  logic [RECHECK_SLOT_W-1:0] recheck_pick;
  logic [QUEUE_BITS-1:0] recheck_queue;
  logic recheck_live;
  logic recheck_turn;
  logic install_missed;
  logic fetch_missed;
  logic recheck_capture;

  // candidate head
  logic cand_valid_r;
  logic [CHANNEL_BITS-1:0] cand_channel_r;
  logic cand_fetched_r;
  gap_head_t cand_installed_head;
  gap_head_t cand_fetched_head;
  gap_head_t cand_head;
  logic [APPEND_W-1:0] cand_appends_rd;
  logic [APPEND_W-1:0] cand_appends;

  // pop
  logic pop;
  logic [QUEUE_BITS-1:0] pop_queue;
  gap_head_t pop_head;
  logic [APPEND_W-1:0] pop_appends;
  logic [APPEND_W-1:0] pop_count_nxt;
  logic refetch;

  // pipeline reads
  logic [APPEND_W-1:0] pipeline_pops;
  logic rd_in_init_r;

  // discard queue, in flops
  gap_head_t discard_head_r;
  logic [NODE_W-1:0] discard_anchor_r;
  logic [APPEND_W-1:0] discard_pops_r;
  logic [5:0] discard_flags_r;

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
  assign fetch_request = wake_r & ~head_valid_r & ~fetching_r;

  dfh_gap_pick #(
      .WIDTH(QUEUES)
  ) u_fetch_pick (
      .i_request(fetch_request),
      .i_start  (fetch_ptr_r),
      .o_valid  (fetch_pick_valid),
      .o_index  (fetch_pick)
  );

  // anchor, pop count and append count of the picked channel, read in f0
  assign channel_wake = i_wake && !i_wake_queue[QUEUE_BITS-1];

  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(NODE_W)
  ) u_anchor_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (i_pop_channel || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : cand_channel_r),
      .i_wr_data (i_init_wr ? ANCHOR_FIRST + NODE_W'(i_init_channel) : pop_head.link.node),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && fetch_pick_valid),
      .i_rd_addr (CHANNEL_BITS'(fetch_pick)),
      .o_rd_data (f1_anchor_rd)
  );

  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(APPEND_W)
  ) u_fetch_pops_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (i_pop_channel || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : cand_channel_r),
      .i_wr_data (i_init_wr ? '0 : pop_count_nxt),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && fetch_pick_valid),
      .i_rd_addr (CHANNEL_BITS'(fetch_pick)),
      .o_rd_data (f1_pops_rd)
  );

  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(APPEND_W)
  ) u_fetch_appends_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (channel_wake || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : CHANNEL_BITS'(i_wake_queue)),
      .i_wr_data (i_init_wr ? '0 : i_wake_appends),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && fetch_pick_valid),
      .i_rd_addr (CHANNEL_BITS'(fetch_pick)),
      .o_rd_data (f1_appends_rd)
  );

  // the discard queue's own anchor and pop count
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_anchor_r <= ANCHOR_FIRST + NODE_W'(DISCARD);
      discard_pops_r   <= '0;
    end else if (i_pop_discard) begin
      discard_anchor_r <= pop_head.link.node;
      discard_pops_r   <= pop_count_nxt;
    end
  end

  assign f1_discard = (f1_queue_r == DISCARD);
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
        fetch_ptr_r <= (fetch_pick == DISCARD) ? '0 : fetch_pick + 1'b1;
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
      .DEPTH(CHANNELS),
      .WIDTH(HEAD_W)
  ) u_installed_head_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && install && !i_wake_queue[QUEUE_BITS-1]),
      .i_wr_addr (CHANNEL_BITS'(i_wake_queue)),
      .i_wr_data (install_head),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && i_head_rd),
      .i_rd_addr (i_head_rd_channel),
      .o_rd_data (cand_installed_head)
  );

  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(HEAD_W)
  ) u_fetched_head_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && f2_valid_r && !f2_queue_r[QUEUE_BITS-1]),
      .i_wr_addr (CHANNEL_BITS'(f2_queue_r)),
      .i_wr_data (f2_head),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && i_head_rd),
      .i_rd_addr (i_head_rd_channel),
      .o_rd_data (cand_fetched_head)
  );

  // first cells of the heads again, for the written poll
  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(CELL_W)
  ) u_installed_cell_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && install && !i_wake_queue[QUEUE_BITS-1]),
      .i_wr_addr (CHANNEL_BITS'(i_wake_queue)),
      .i_wr_data (i_wake_link.elem[CELL_W-1:0]),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && poll_pick_valid),
      .i_rd_addr (CHANNEL_BITS'(poll_pick)),
      .o_rd_data (poll_installed_cell)
  );

  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(CELL_W)
  ) u_fetched_cell_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && f2_valid_r && !f2_queue_r[QUEUE_BITS-1]),
      .i_wr_addr (CHANNEL_BITS'(f2_queue_r)),
      .i_wr_data (i_link_rd_data.elem[CELL_W-1:0]),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && poll_pick_valid),
      .i_rd_addr (CHANNEL_BITS'(poll_pick)),
      .o_rd_data (poll_fetched_cell)
  );

  // written poll of held heads, a landing fetch asks first
  dfh_gap_pick #(
      .WIDTH(QUEUES)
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
        poll_ptr_r     <= (poll_pick == DISCARD) ? '0 : poll_pick + 1'b1;
      end
    end
  end

  always_comb begin
    if (poll_queue_r == DISCARD) begin
      poll_cell = discard_head_r.link.elem[CELL_W-1:0];
    end else if (poll_fetched_r) begin
      poll_cell = poll_fetched_cell;
    end else begin
      poll_cell = poll_installed_cell;
    end
  end

  // A held packet's last row reaches dfh_buf a few cycles after its append, so the check of a
  // new head usually misses, and the heads of several ports miss together. dfh_buf writes last
  // rows in about the order of the appends, so the heads that missed are checked again in that
  // order, one a cycle after a landing fetch and ahead of the installed head, whose check then
  // joins the set. The oldest is checked until it is written, or four times, so that a long
  // packet does not hold up the rest. A slot is emptied when it is checked with its head written
  // or gone, or when its queue pops, so that it never checks the cell of an older head. A full
  // set takes no more, and the poll covers those heads.
  assign install_missed = install_valid_r && head_valid_r[install_queue_r] &&
      (f2_valid_r || recheck_turn || !i_written);
  assign fetch_missed = f2_valid_r && f2_held && !i_written;
  assign recheck_capture = (install_missed || fetch_missed) && !recheck_valid_r[recheck_wr_ptr_r];

  dfh_gap_pick #(
      .WIDTH(RECHECK_SLOTS)
  ) u_recheck_pick (
      .i_request(recheck_valid_r),
      .i_start  (recheck_rd_ptr_r),
      .o_valid  (recheck_pick_valid),
      .o_index  (recheck_pick)
  );

  assign recheck_queue = recheck_queue_r[recheck_pick];
  assign recheck_live  = head_valid_r[recheck_queue] && !head_written_r[recheck_queue];
  assign recheck_turn  = recheck_pick_valid && !f2_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recheck_valid_r  <= '0;
      recheck_wr_ptr_r <= '0;
      recheck_rd_ptr_r <= '0;
      recheck_tries_r  <= '0;
    end else begin
      if (recheck_turn) begin
        if (i_written || !recheck_live) begin
          recheck_valid_r[recheck_pick] <= 1'b0;
        end
        if (i_written || !recheck_live || (recheck_tries_r == '1)) begin
          recheck_rd_ptr_r <= recheck_pick + 1'b1;
          recheck_tries_r  <= '0;
        end else begin
          recheck_rd_ptr_r <= recheck_pick;
          recheck_tries_r  <= recheck_tries_r + 1'b1;
        end
      end
      for (int slot = 0; slot < RECHECK_SLOTS; slot++) begin
        if (pop && (pop_queue == recheck_queue_r[slot])) begin
          recheck_valid_r[slot] <= 1'b0;
        end
      end
      if (recheck_capture) begin
        recheck_valid_r[recheck_wr_ptr_r] <= 1'b1;
        recheck_wr_ptr_r <= recheck_wr_ptr_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (recheck_capture) begin
      recheck_queue_r[recheck_wr_ptr_r] <= install_missed ? install_queue_r : f2_queue_r;
      recheck_cell_r[recheck_wr_ptr_r] <= install_missed ? install_cell_r :
          i_link_rd_data.elem[CELL_W-1:0];
    end
  end

  // written check, a landing fetch first, then the recheck, an installed head and the poll
  assign o_written_cell = f2_valid_r ? i_link_rd_data.elem[CELL_W-1:0] :
      recheck_turn ? recheck_cell_r[recheck_pick] : install_valid_r ? install_cell_r : poll_cell;

  // candidate, read in the cycle it is picked
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r   <= 1'b0;
      cand_channel_r <= '0;
      cand_fetched_r <= 1'b0;
    end else begin
      cand_valid_r <= i_head_rd;
      if (i_head_rd) begin
        cand_channel_r <= i_head_rd_channel;
        cand_fetched_r <= head_fetched_r[QUEUE_BITS'(i_head_rd_channel)];
      end
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(APPEND_W)
  ) u_cand_appends_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (channel_wake || i_init_wr)),
      .i_wr_addr (i_init_wr ? i_init_channel : CHANNEL_BITS'(i_wake_queue)),
      .i_wr_data (i_init_wr ? '0 : i_wake_appends),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && i_head_rd),
      .i_rd_addr (i_head_rd_channel),
      .o_rd_data (cand_appends_rd)
  );

  // the candidate sees the append count of the cycle before, like the fetch
  assign cand_head = cand_fetched_r ? cand_fetched_head : cand_installed_head;
  assign cand_appends = (append_wr_r && (append_wr_queue_r == QUEUE_BITS'(cand_channel_r))) ?
      append_wr_count_r : cand_appends_rd;

  // the popped element's node becomes the anchor, and its next link is read at once
  assign pop = i_pop_channel || i_pop_discard;
  assign pop_queue = i_pop_discard ? DISCARD : QUEUE_BITS'(cand_channel_r);
  assign pop_head = i_pop_discard ? discard_head_r : cand_head;
  assign pop_appends = i_pop_discard ? i_discard_appends : cand_appends;
  assign pop_count_nxt = pop_head.pops + 1'b1;
  assign refetch = pop && (pop_count_nxt != pop_appends);
  assign o_link_rd = refetch || (f1_read && !f1_drop);
  assign o_link_rd_node = refetch ? pop_head.link.node : f1_anchor;

  // pop counts read by the pipeline
  dfh_ram_1r1w #(
      .DEPTH(CHANNELS),
      .WIDTH(APPEND_W)
  ) u_pipeline_pops_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && (i_pop_channel || i_init_wr)),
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
    if (f2_valid_r && (f2_queue_r == DISCARD)) begin
      discard_head_r <= f2_head;
    end else if (install && (i_wake_queue == DISCARD)) begin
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
    end else if (recheck_turn) begin
      if (i_written && recheck_live) begin
        head_written_nxt[recheck_queue] = 1'b1;
      end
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

  // The gate enables come from flops through a few gates, so the gate latches never borrow.
  // Each term covers the cycles in which one source can write a group: the commands in progress
  // for appends, a pending fetch request, the fetch stages, the installed-head, recheck and poll
  // checks, and the candidate for pops.
  always_comb begin
    group_write = i_cmd_groups;
    for (int group = 0; group < GROUPS; group++) begin
      group_write[group] = group_write[group] || (|fetch_request[group*GROUP_SIZE+:GROUP_SIZE]);
    end
    group_write = group_write | group_of(f1_valid_r, f1_queue_r);
    group_write = group_write | group_of(f2_valid_r, f2_queue_r);
    group_write = group_write | group_of(install_valid_r, install_queue_r);
    group_write = group_write | group_of(poll_valid_r, poll_queue_r);
    for (int slot = 0; slot < RECHECK_SLOTS; slot++) begin
      group_write = group_write | group_of(recheck_valid_r[slot], recheck_queue_r[slot]);
    end
    group_write = group_write | group_of(cand_valid_r, QUEUE_BITS'(cand_channel_r));
  end

  dfh_group_gate #(
      .GROUPS (GROUPS),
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
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      discard_flags_r <= '0;
    end else begin
      discard_flags_r <= {
        head_valid_nxt[DISCARD],
        head_held_nxt[DISCARD],
        head_written_nxt[DISCARD],
        head_fetched_nxt[DISCARD],
        wake_nxt[DISCARD],
        fetching_nxt[DISCARD]
      };
    end
  end

  assign head_valid_r[DISCARD] = discard_flags_r[5];
  assign head_held_r[DISCARD] = discard_flags_r[4];
  assign head_written_r[DISCARD] = discard_flags_r[3];
  assign head_fetched_r[DISCARD] = discard_flags_r[2];
  assign wake_r[DISCARD] = discard_flags_r[1];
  assign fetching_r[DISCARD] = discard_flags_r[0];

  // channel queues, one gated clock per group
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int BASE = group * GROUP_SIZE;

    logic [GROUP_SIZE-1:0] head_valid_group_r;
    logic [GROUP_SIZE-1:0] head_held_group_r;
    logic [GROUP_SIZE-1:0] head_written_group_r;
    logic [GROUP_SIZE-1:0] head_fetched_group_r;
    logic [GROUP_SIZE-1:0] wake_group_r;
    logic [GROUP_SIZE-1:0] fetching_group_r;

    always_ff @(posedge group_clk[group]) begin
      if (!i_rst_n) begin
        head_valid_group_r   <= '0;
        head_held_group_r    <= '0;
        head_written_group_r <= '0;
        head_fetched_group_r <= '0;
        wake_group_r         <= '0;
        fetching_group_r     <= '0;
      end else begin
        head_valid_group_r   <= head_valid_nxt[BASE+:GROUP_SIZE];
        head_held_group_r    <= head_held_nxt[BASE+:GROUP_SIZE];
        head_written_group_r <= head_written_nxt[BASE+:GROUP_SIZE];
        head_fetched_group_r <= head_fetched_nxt[BASE+:GROUP_SIZE];
        wake_group_r         <= wake_nxt[BASE+:GROUP_SIZE];
        fetching_group_r     <= fetching_nxt[BASE+:GROUP_SIZE];
      end
    end

    assign head_valid_r[BASE+:GROUP_SIZE] = head_valid_group_r;
    assign head_held_r[BASE+:GROUP_SIZE] = head_held_group_r;
    assign head_written_r[BASE+:GROUP_SIZE] = head_written_group_r;
    assign head_fetched_r[BASE+:GROUP_SIZE] = head_fetched_group_r;
    assign wake_r[BASE+:GROUP_SIZE] = wake_group_r;
    assign fetching_r[BASE+:GROUP_SIZE] = fetching_group_r;

    assign group_state_nxt[group] = {
      head_valid_nxt[BASE+:GROUP_SIZE],
      head_held_nxt[BASE+:GROUP_SIZE],
      head_written_nxt[BASE+:GROUP_SIZE],
      head_fetched_nxt[BASE+:GROUP_SIZE],
      wake_nxt[BASE+:GROUP_SIZE],
      fetching_nxt[BASE+:GROUP_SIZE]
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

  assign o_head_valid = head_valid_r;
  assign o_head_held = head_held_r;
  assign o_head_written = head_written_r;
  assign o_cand_valid = cand_valid_r;
  assign o_cand_channel = cand_channel_r;
  assign o_pop_head = pop_head;

  // every state change needs a head, a fetch, a poll, a candidate or an append in flight
  assign o_busy = (|head_valid_r) || (|wake_r) || (|fetching_r) || f1_valid_r || f2_valid_r ||
      install_valid_r || poll_valid_r || (|recheck_valid_r) || cand_valid_r || append_wr_r;

`ifndef SYNTHESIS
  // counts as the flops of a single-cycle design would hold them
  logic [APPEND_W-1:0] shadow_appends_r[QUEUES];
  logic [APPEND_W-1:0] shadow_pops_r[QUEUES];
  logic [APPEND_W-1:0] pop_backlog;
  logic [APPEND_W-1:0] shadow_rd_pops;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        shadow_appends_r[queue] <= '0;
        shadow_pops_r[queue] <= '0;
      end
    end else begin
      if (i_wake) shadow_appends_r[i_wake_queue] <= i_wake_appends;
      if (pop) shadow_pops_r[pop_queue] <= pop_count_nxt;
    end
  end

  assign pop_backlog = shadow_appends_r[pop_queue] - shadow_pops_r[pop_queue];
  assign shadow_rd_pops = shadow_pops_r[QUEUE_BITS'(i_rd_channel)];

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

  property p_pipeline_pops;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |=> (o_rd_pops == $past(
        shadow_rd_pops
    ));
  endproperty
  a_pipeline_pops :
  assert property (p_pipeline_pops);

  property p_pop_ready;
    @(posedge i_clk) disable iff (!i_rst_n) pop |-> head_valid_r[pop_queue] && ((elem_kind_of(
        pop_head.link.elem
    ) != ELEM_HELD) || head_written_r[pop_queue]);
  endproperty
  a_pop_ready :
  assert property (p_pop_ready);

  property p_pop_one;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_pop_channel && i_pop_discard);
  endproperty
  a_pop_one :
  assert property (p_pop_one);

  property p_pop_candidate;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop_channel |-> cand_valid_r;
  endproperty
  a_pop_candidate :
  assert property (p_pop_candidate);

  property p_fetch_no_head;
    @(posedge i_clk) disable iff (!i_rst_n) f2_valid_r |-> !head_valid_r[f2_queue_r];
  endproperty
  a_fetch_no_head :
  assert property (p_fetch_no_head);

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

  // a group's clock runs in every cycle in which one of its flags can change
  for (genvar group = 0; group < GROUPS; group++) begin : g_gate_check
    property p_group_open;
      @(posedge i_clk) disable iff (!i_rst_n)
      (group_state_nxt[group] != group_state_r[group]) |-> o_group_clk_en[group];
    endproperty
    a_group_open :
    assert property (p_group_open);
  end

  property p_wake_open;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_wake && !i_wake_queue[QUEUE_BITS-1]) |-> o_group_clk_en[group_index(
        CHANNEL_BITS'(i_wake_queue)
    )];
  endproperty
  a_wake_open :
  assert property (p_wake_open);

  property p_pop_open;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop_channel |-> o_group_clk_en[group_index(
        cand_channel_r
    )];
  endproperty
  a_pop_open :
  assert property (p_pop_open);

  property p_fetch_open;
    @(posedge i_clk) disable iff (!i_rst_n)
    (fetch_pick_valid && !fetch_pick[QUEUE_BITS-1]) |-> o_group_clk_en[group_index(
        CHANNEL_BITS'(fetch_pick)
    )];
  endproperty
  a_fetch_open :
  assert property (p_fetch_open);

  // an idle queue with no append keeps its state
  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_wake && !i_head_rd) |=> $stable(
        {head_valid_r, head_held_r, head_written_r, head_fetched_r, wake_r, fetching_r}
    ) && $stable(
        {fetch_ptr_r, f1_valid_r, f1_queue_r, f2_valid_r, f2_queue_r, poll_ptr_r, poll_valid_r}
    ) && $stable(
        {poll_queue_r, install_valid_r, install_queue_r, install_cell_r, cand_valid_r}
    ) && $stable(
        {recheck_valid_r, recheck_wr_ptr_r, recheck_rd_ptr_r, recheck_tries_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
