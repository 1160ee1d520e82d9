module dfh_gap_rel_queue_wrap
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
#(
    parameter  int QUEUES       = 3,
    parameter  int NODES        = 6,
    parameter  int GROUP_SIZE   = 1,
    localparam int CHANNELS     = QUEUES - 1,
    localparam int CHANNEL_BITS = $clog2(CHANNELS),
    localparam int QUEUE_BITS   = CHANNEL_BITS + 1,
    localparam int GROUPS       = CHANNELS / GROUP_SIZE
) (
    input logic i_clk,
    input logic i_rst_n,

    // One append a cycle. An element on a node from the free pool goes to a queue or to the end
    // of the pending segment, or the pending segment goes onto its queue as one run.
    input logic                  i_append,
    input logic                  i_append_to_segment,
    input logic                  i_append_run,
    input logic [QUEUE_BITS-1:0] i_append_queue,
    input logic [    NODE_W-1:0] i_append_node,
    input logic [           1:0] i_append_kind,

    // picks and pops as the release engine makes them
    input logic                    i_head_rd,
    input logic [CHANNEL_BITS-1:0] i_head_rd_channel,
    input logic                    i_pop_channel,
    input logic                    i_pop_discard,

    input logic i_written
);

  localparam int TAG_INDEX_W = 4;
  localparam int TAG_W = QUEUE_BITS + TAG_INDEX_W;
  localparam int NODE_BITS = $clog2(NODES);
  localparam int LINK_W = $bits(gap_link_t);
  localparam int ANCHOR_FIRST = NODES - QUEUES;
  localparam logic [QUEUE_BITS-1:0] DISCARD = QUEUE_BITS'(CHANNELS);
  localparam int GROUP_BITS = $clog2(GROUP_SIZE);
  localparam logic [QUEUE_BITS:0] FREE = (QUEUE_BITS + 1)'(QUEUES);
  localparam logic [QUEUE_BITS:0] SEGMENT = (QUEUE_BITS + 1)'(QUEUES + 1);

  logic first_r = 1'b1;
  logic init_wr;
  logic init_done_r;
  logic [CHANNEL_BITS-1:0] init_index_r;

  // command side of the queues: tails, append counts, and the owner of every node
  logic [NODE_W-1:0] tail_r[QUEUES];
  logic [APPEND_W-1:0] appends_r[QUEUES];
  logic [QUEUE_BITS:0] owner_r[NODES];
  logic [TAG_INDEX_W-1:0] next_index_r[QUEUES];
  logic [APPEND_W-1:0] wake_appends;
  logic [ELEM_W-1:0] append_elem;
  logic [TAG_W-1:0] append_tag;
  gap_link_t append_link;

  // the pending segment: its queue, first link, last node and length
  logic [QUEUE_BITS-1:0] segment_queue_r;
  gap_link_t segment_first_r;
  logic [NODE_W-1:0] segment_tail_r;
  logic [APPEND_W-1:0] segment_count_r;
  logic wake;
  logic run;
  logic link_wr;
  logic [NODE_W-1:0] link_wr_node;
  gap_link_t link_wr_data;
  logic [GROUPS-1:0] cmd_groups;

  // release queue ports
  logic [GROUPS-1:0] group_clk_en;
  logic queue_busy;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [APPEND_W-1:0] rd_pops;
  logic link_rd;
  logic [NODE_W-1:0] link_rd_node;
  gap_link_t link_rd_data;
  logic [CELL_W-1:0] written_cell;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [QUEUES-1:0] head_valid;
  logic [QUEUES-1:0] head_held;
  logic [QUEUES-1:0] head_written;
  logic cand_valid;
  logic [CHANNEL_BITS-1:0] cand_channel;
  gap_head_t pop_head;

  // popped element and what it should be
  logic pop;
  logic [QUEUE_BITS-1:0] pop_queue;
  logic [TAG_W-1:0] pop_tag;
  logic [TAG_INDEX_W-1:0] expect_index_r[QUEUES];
  logic [NODE_W-1:0] pop_node;
  logic [NODE_W-1:0] pop_anchor;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // the walk over the channel rows, then traffic
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r  <= 1'b0;
      init_index_r <= '0;
    end else if (!init_done_r) begin
      init_index_r <= init_index_r + 1'b1;
      if (32'(init_index_r) == CHANNELS - 1) init_done_r <= 1'b1;
    end
  end

  assign init_wr = !init_done_r;

  // Element values carry their queue and their place in it, in bits that the bases of the three
  // kinds leave clear. A segment's elements take the places after those of its queue.
  assign append_tag = {
    i_append_queue,
    next_index_r[i_append_queue] + (i_append_to_segment ? TAG_INDEX_W'(segment_count_r) : '0)
  };
  always_comb begin
    case (i_append_kind)
      2'd1: append_elem = ELEM_GAP_BASE + ELEM_W'(append_tag);
      2'd2: append_elem = ELEM_CTRL_BASE + ELEM_W'(append_tag);
      default: append_elem = ELEM_W'(append_tag);
    endcase
  end
  assign append_link = '{node: i_append_node, elem: append_elem};
  assign run = i_append && i_append_run;
  assign wake = i_append && !i_append_to_segment;
  assign wake_appends = appends_r[i_append_queue] + (run ? segment_count_r : APPEND_W'(1));

  // the link behind a queue's tail, or behind the segment's last node when the segment grows
  assign link_wr = i_append && !(i_append_to_segment && (segment_count_r == '0));
  assign link_wr_node = i_append_to_segment ? segment_tail_r : tail_r[i_append_queue];
  assign link_wr_data = run ? segment_first_r : append_link;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        tail_r[queue] <= NODE_W'(ANCHOR_FIRST + queue);
        appends_r[queue] <= '0;
        next_index_r[queue] <= '0;
        expect_index_r[queue] <= '0;
      end
      for (int node = 0; node < NODES; node++) begin
        owner_r[node] <= (node >= ANCHOR_FIRST) ? (QUEUE_BITS + 1)'(node - ANCHOR_FIRST) : FREE;
      end
      segment_count_r <= '0;
    end else begin
      if (pop) begin
        owner_r[NODE_BITS'(pop_anchor)] <= FREE;
        expect_index_r[pop_queue] <= expect_index_r[pop_queue] + 1'b1;
      end
      if (wake) begin
        tail_r[i_append_queue] <= run ? segment_tail_r : i_append_node;
        appends_r[i_append_queue] <= wake_appends;
        next_index_r[i_append_queue] <= next_index_r[i_append_queue] +
            (run ? TAG_INDEX_W'(segment_count_r) : TAG_INDEX_W'(1));
      end
      if (i_append && !i_append_run) begin
        owner_r[NODE_BITS'(i_append_node)] <= i_append_to_segment ? SEGMENT :
            (QUEUE_BITS + 1)'(i_append_queue);
      end
      if (run) begin
        for (int node = 0; node < NODES; node++) begin
          if (owner_r[node] == SEGMENT) owner_r[node] <= (QUEUE_BITS + 1)'(i_append_queue);
        end
        segment_count_r <= '0;
      end
      if (i_append && i_append_to_segment) begin
        if (segment_count_r == '0) begin
          segment_queue_r <= i_append_queue;
          segment_first_r <= append_link;
        end
        segment_tail_r  <= i_append_node;
        segment_count_r <= segment_count_r + 1'b1;
      end
    end
  end

  // The groups of appends come straight from the append here. In the unit they come from a flop,
  // which a check in dfh_gap_cmd ties to the append.
  always_comb begin
    cmd_groups = '0;
    if (wake && !i_append_queue[QUEUE_BITS-1]) begin
      cmd_groups[CHANNEL_BITS'(i_append_queue)>>GROUP_BITS] = 1'b1;
    end
  end

  // reset first, appends of free nodes after the walk, and picks and pops as dfh_gap_rel makes
  // them
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (!first_r) assume (i_rst_n);
    assume (!i_append || (init_done_r && (32'(i_append_queue) < QUEUES) &&
        !(i_append_to_segment && i_append_run)));
    if (i_append && !i_append_run) begin
      assume ((32'(i_append_node) < NODES) && (owner_r[NODE_BITS'(i_append_node)] == FREE) &&
              (i_append_kind != 2'd3));
    end
    // a segment grows and moves onto its own queue, which takes no single element meanwhile
    if (segment_count_r == '0) begin
      assume (!run);
    end else if (i_append) begin
      assume ((i_append_queue == segment_queue_r) == (i_append_to_segment || i_append_run));
    end
    assume (!i_head_rd || ((32'(i_head_rd_channel) < CHANNELS) &&
        head_valid[i_head_rd_channel] && !(cand_valid && (cand_channel == i_head_rd_channel)) &&
        (!head_held[i_head_rd_channel] || head_written[i_head_rd_channel])));
    assume (!i_pop_channel || (cand_valid && head_valid[cand_channel]));
    assume (!i_pop_discard || (head_valid[DISCARD] && (!head_held[DISCARD] ||
        head_written[DISCARD])));
    assume (!(i_pop_channel && i_pop_discard));
  end

  dfh_ram_1r1w #(
      .DEPTH(NODES),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && link_wr),
      .i_wr_addr (NODE_BITS'(link_wr_node)),
      .i_wr_data (link_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (i_rst_n && link_rd),
      .i_rd_addr (NODE_BITS'(link_rd_node)),
      .o_rd_data (link_rd_data)
  );

  dfh_gap_rel_queue #(
      .QUEUES    (QUEUES),
      .NODES     (NODES),
      .GROUP_SIZE(GROUP_SIZE)
  ) u_queue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_wr        (init_wr),
      .i_init_channel   (init_index_r),
      .i_test_mode      (1'b0),
      .i_group_gating   (1'b0),
      .i_cmd_groups     (cmd_groups),
      .o_group_clk_en   (group_clk_en),
      .o_busy           (queue_busy),
      .i_wake           (wake),
      .i_wake_queue     (i_append_queue),
      .i_wake_link      (link_wr_data),
      .i_wake_anchor    (tail_r[i_append_queue]),
      .i_wake_pops      (appends_r[i_append_queue]),
      .i_wake_appends   (wake_appends),
      .i_discard_appends(appends_r[DISCARD]),
      .i_rd_valid       (1'b0),
      .i_rd_channel     ('0),
      .o_rd_pops        (rd_pops),
      .o_link_rd        (link_rd),
      .o_link_rd_node   (link_rd_node),
      .i_link_rd_data   (link_rd_data),
      .o_written_cell   (written_cell),
      .i_written        (i_written),
      .o_head_valid     (head_valid),
      .o_head_held      (head_held),
      .o_head_written   (head_written),
      .i_head_rd        (i_head_rd),
      .i_head_rd_channel(i_head_rd_channel),
      .o_cand_valid     (cand_valid),
      .o_cand_channel   (cand_channel),
      .i_pop_channel    (i_pop_channel),
      .i_pop_discard    (i_pop_discard),
      .o_pop_head       (pop_head)
  );

  dfh_gap_node_props #(
      .QUEUES    (QUEUES),
      .NODES     (NODES),
      .QUEUE_BITS(QUEUE_BITS)
  ) u_node_props (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_link_wr     (link_wr),
      .i_link_wr_node(link_wr_node),
      .i_link_wr_data(link_wr_data),
      .i_node_take   (i_append && !i_append_run),
      .i_node        (i_append_node),
      .i_pop         (pop),
      .i_pop_queue   (pop_queue),
      .i_pop_anchor  (pop_anchor),
      .i_pop_elem    (pop_head.link.elem)
  );

  // the popped element is the next of its own queue, in append order
  assign pop = i_pop_channel || i_pop_discard;
  assign pop_queue = i_pop_discard ? DISCARD : QUEUE_BITS'(cand_channel);
  assign pop_tag = pop_head.link.elem[TAG_W-1:0];
  assign pop_node = pop_head.link.node;
  assign pop_anchor = pop_head.anchor;

  // paths that the bound has to reach
  always_comb begin
    if (i_rst_n) begin
      cover (pop && (pop_head.pops == 16'd1));
      cover (pop && (pop_head.pops == 16'd2));
      cover (pop && (pop_queue == DISCARD) && (pop_head.pops == 16'd1));
      cover (i_append && (32'(i_append_node) >= ANCHOR_FIRST));
      cover (run && (segment_count_r == 16'd2));
      cover (pop && (32'(pop_anchor) < ANCHOR_FIRST));
    end
  end

  // Invariants of the queues as the command side builds them. From each queue's anchor the link
  // RAM leads through exactly as many nodes as the queue holds elements, to its tail, and the
  // elements met on the way carry the places still owed in order. The nodes of that chain are
  // the nodes the queue owns, so no node is on two queues or on a queue and in the free pool.
  localparam int CHAIN = NODES - QUEUES;

  gap_link_t links[NODES];
  logic [QUEUES-1:0] row_ready;
  logic [NODE_W-1:0] anchor[QUEUES];
  logic [APPEND_W-1:0] backlog[QUEUES];
  gap_head_t head[QUEUES];
  logic chain_wrong;
  logic owners_wrong;
  logic links_wrong;
  logic shadow_wrong;

  always_comb begin
    for (int node = 0; node < NODES; node++) links[node] = u_link_ram.mem[node];
    for (int queue = 0; queue < QUEUES; queue++) begin
      row_ready[queue] = init_done_r || (queue == QUEUES - 1) || (queue < 32'(init_index_r));
      if (queue == QUEUES - 1) begin
        anchor[queue]  = u_queue.discard_anchor_r;
        backlog[queue] = appends_r[queue] - u_queue.discard_pops_r;
        head[queue]    = u_queue.discard_head_r;
      end else begin
        anchor[queue] = row_ready[queue] ? u_queue.u_anchor_ram.mem[queue] :
            NODE_W'(ANCHOR_FIRST + queue);
        backlog[queue] = appends_r[queue] -
            (row_ready[queue] ? u_queue.u_fetch_pops_ram.mem[queue] : '0);
        head[queue] = u_queue.head_fetched_r[queue] ? u_queue.u_fetched_head_ram.mem[queue] :
            u_queue.u_installed_head_ram.mem[queue];
      end
    end
  end

  always_comb begin
    chain_wrong = 1'b0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      logic [NODE_W-1:0] node;
      logic [ NODES-1:0] seen;
      node = anchor[queue];
      seen = '0;
      if ((32'(backlog[queue]) > CHAIN) ||
          (TAG_INDEX_W'(backlog[queue]) != next_index_r[queue] - expect_index_r[queue])) begin
        chain_wrong = 1'b1;
      end
      for (int step = 0; step <= CHAIN; step++) begin
        if (step <= 32'(backlog[queue])) begin
          if ((32'(node) >= NODES) || seen[NODE_BITS'(node)] ||
              (owner_r[NODE_BITS'(node)] != (QUEUE_BITS + 1)'(queue))) begin
            chain_wrong = 1'b1;
          end
          seen[NODE_BITS'(node)] = 1'b1;
          if (step == 32'(backlog[queue])) begin
            if (node != tail_r[queue]) chain_wrong = 1'b1;
          end else begin
            if (links[NODE_BITS'(node)].elem[TAG_W-1:0] !=
                {QUEUE_BITS'(queue), expect_index_r[queue] + TAG_INDEX_W'(step)}) begin
              chain_wrong = 1'b1;
            end
            node = links[NODE_BITS'(node)].node;
          end
        end
      end
    end

    // the pending segment, from its first link through its own nodes to its last
    begin
      logic [NODE_W-1:0] node;
      logic [ NODES-1:0] seen;
      node = segment_first_r.node;
      seen = '0;
      if ((32'(segment_count_r) > CHAIN) || ((segment_count_r != '0) &&
          (segment_first_r.elem[TAG_W-1:0] != {segment_queue_r, next_index_r[segment_queue_r]}))) begin
        chain_wrong = 1'b1;
      end
      for (int step = 0; step < CHAIN; step++) begin
        if (step < 32'(segment_count_r)) begin
          if ((32'(node) >= NODES) || seen[NODE_BITS'(node)] ||
              (owner_r[NODE_BITS'(node)] != SEGMENT)) begin
            chain_wrong = 1'b1;
          end
          seen[NODE_BITS'(node)] = 1'b1;
          if (step == 32'(segment_count_r) - 1) begin
            if (node != segment_tail_r) chain_wrong = 1'b1;
          end else begin
            if (links[NODE_BITS'(node)].elem[TAG_W-1:0] != {
                  segment_queue_r, next_index_r[segment_queue_r] + TAG_INDEX_W'(step + 1)
                }) begin
              chain_wrong = 1'b1;
            end
            node = links[NODE_BITS'(node)].node;
          end
        end
      end
    end
  end

  always_comb begin
    int free_nodes;
    owners_wrong = 1'b0;
    free_nodes   = NODES;
    for (int queue = 0; queue < QUEUES; queue++) begin
      int owned;
      owned = 0;
      for (int node = 0; node < NODES; node++) begin
        if (owner_r[node] == (QUEUE_BITS + 1)'(queue)) owned++;
      end
      if (owned != 32'(backlog[queue]) + 1) owners_wrong = 1'b1;
      free_nodes -= owned;
    end
    begin
      int owned;
      owned = 0;
      for (int node = 0; node < NODES; node++) begin
        if (owner_r[node] == SEGMENT) owned++;
      end
      if (owned != 32'(segment_count_r)) owners_wrong = 1'b1;
      free_nodes -= owned;
    end
    for (int node = 0; node < NODES; node++) begin
      if (32'(owner_r[node]) > QUEUES + 1) owners_wrong = 1'b1;
      if (owner_r[node] == FREE) free_nodes--;
    end
    if (free_nodes != 0) owners_wrong = 1'b1;
  end

  // the heads and the link being read hold the link behind the anchor
  always_comb begin
    links_wrong = 1'b0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (u_queue.head_valid_r[queue] &&
          (head[queue].link != links[NODE_BITS'(anchor[queue])])) begin
        links_wrong = 1'b1;
      end
    end
    if (u_queue.f2_valid_r && (link_rd_data != links[NODE_BITS'(u_queue.f2_anchor_r)])) begin
      links_wrong = 1'b1;
    end
    if (u_queue.cand_valid_r &&
        (u_queue.cand_head.link != links[NODE_BITS'(anchor[cand_channel])])) begin
      links_wrong = 1'b1;
    end
  end

  // the copies that the property modules keep
  always_comb begin
    shadow_wrong = 1'b0;
    for (int node = 0; node < NODES; node++) begin
      logic owned;
      logic [QUEUE_BITS-1:0] queue;
      owned = (owner_r[node] != FREE);
      queue = QUEUE_BITS'(owner_r[node]);
      if (u_node_props.used_r[node] != owned) shadow_wrong = 1'b1;
      if ((owner_r[node] == SEGMENT) &&
          (u_node_props.linked_r[node] != (segment_tail_r != NODE_W'(node)))) begin
        shadow_wrong = 1'b1;
      end
      if (owned && (owner_r[node] != SEGMENT) &&
          (u_node_props.linked_r[node] != (tail_r[queue] != NODE_W'(node)))) begin
        shadow_wrong = 1'b1;
      end
      if (u_node_props.linked_r[node] && (u_node_props.link_r[node] != links[node])) begin
        shadow_wrong = 1'b1;
      end
    end
    for (int queue = 0; queue < QUEUES; queue++) begin
      if ((u_node_props.anchor_r[queue] != anchor[queue]) ||
          (u_queue.u_rel_queue_props.appends_r[queue] != appends_r[queue])) begin
        shadow_wrong = 1'b1;
      end
    end

    // nothing moves during the walk
    if (!init_done_r) begin
      if ((32'(init_index_r) >= CHANNELS) || (u_queue.head_valid_r != '0) ||
          (u_queue.wake_r != '0) || (u_queue.fetching_r != '0) || u_queue.cand_valid_r ||
          u_queue.append_wr_r || (segment_count_r != '0)) begin
        shadow_wrong = 1'b1;
      end
      for (int queue = 0; queue < QUEUES; queue++) begin
        if ((appends_r[queue] != '0) || (u_queue.u_rel_queue_props.pops_r[queue] != '0) ||
            (u_queue.u_rel_queue_props.anchor_r[queue] != NODE_W'(ANCHOR_FIRST + queue))) begin
          shadow_wrong = 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (i_rst_n) begin
      assert (!chain_wrong);
      assert (!shadow_wrong);
      assert (!owners_wrong);
      assert (!links_wrong);

      // The invariants of the unit are asserted here as well, because a clocked assertion is
      // checked a cycle late in the proof and the induction would need another step.
      assert (!u_queue.u_rel_queue_props.rows_wrong);
      assert (!u_queue.u_rel_queue_props.flags_wrong);
      assert (!u_queue.u_rel_queue_props.heads_wrong);
      assert (!u_queue.u_rel_queue_props.stages_wrong);
    end
  end

  always_comb begin
    if (i_rst_n && pop) begin
      assert (pop_tag == {pop_queue, expect_index_r[pop_queue]});
      assert (appends_r[pop_queue] != pop_head.pops);
      // both nodes belong to the popping queue, and the anchor alone goes back to the pool
      assert ((32'(pop_anchor) < NODES) && (owner_r[NODE_BITS'(pop_anchor)] ==
          (QUEUE_BITS + 1)'(pop_queue)));
      assert ((32'(pop_node) < NODES) && (owner_r[NODE_BITS'(pop_node)] ==
          (QUEUE_BITS + 1)'(pop_queue)));
    end
  end

endmodule
