module dfh_gap_rel_queue_props
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
#(
    parameter  int QUEUES       = NUM_QUEUES,
    parameter  int NODES        = NUM_NODES,
    parameter  int QUEUE_BITS   = QUEUE_W,
    parameter  int GROUPS       = NUM_GROUPS,
    parameter  int STATE_W      = 6 * CHANNELS_PER_GROUP,
    localparam int CHANNELS     = QUEUES - 1,
    localparam int CHANNEL_BITS = $clog2(CHANNELS)
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_wake,
    input logic      [QUEUE_BITS-1:0] i_wake_queue,
    input logic      [    NODE_W-1:0] i_wake_anchor,
    input logic      [  APPEND_W-1:0] i_wake_appends,
    input logic                       i_install,
    input logic                       i_pop,
    input logic      [QUEUE_BITS-1:0] i_pop_queue,
    input gap_head_t                  i_pop_head,
    input logic      [    QUEUES-1:0] i_head_valid,
    input gap_head_t                  i_discard_head,
    input logic      [    NODE_W-1:0] i_discard_anchor,
    input logic      [  APPEND_W-1:0] i_discard_pops,

    // group gates, with the flags of each group before and after the cycle
    input logic [GROUPS-1:0]              i_group_write,
    input logic [GROUPS-1:0][STATE_W-1:0] i_group_state_nxt,
    input logic [GROUPS-1:0][STATE_W-1:0] i_group_state_r,

    // channel rows, written by the initialization walk first
    input logic                         i_init_wr,
    input logic      [CHANNEL_BITS-1:0] i_init_channel,
    input logic      [      NODE_W-1:0] i_anchor_rows       [CHANNELS],
    input logic      [    APPEND_W-1:0] i_fetch_pops_rows   [CHANNELS],
    input logic      [    APPEND_W-1:0] i_pipeline_pops_rows[CHANNELS],
    input logic      [    APPEND_W-1:0] i_fetch_appends_rows[CHANNELS],
    input logic      [    APPEND_W-1:0] i_cand_appends_rows [CHANNELS],
    input gap_head_t                    i_installed_heads   [CHANNELS],
    input gap_head_t                    i_fetched_heads     [CHANNELS],

    // per-queue flags and the stages that change them
    input logic      [      QUEUES-1:0] i_head_fetched,
    input logic      [      QUEUES-1:0] i_wake_flags,
    input logic      [      QUEUES-1:0] i_fetching,
    input logic                         i_f1_valid,
    input logic      [  QUEUE_BITS-1:0] i_f1_queue,
    input logic      [      NODE_W-1:0] i_f1_anchor_rd,
    input logic      [    APPEND_W-1:0] i_f1_pops_rd,
    input logic      [    APPEND_W-1:0] i_f1_appends_rd,
    input logic                         i_f2_valid,
    input logic      [  QUEUE_BITS-1:0] i_f2_queue,
    input logic      [      NODE_W-1:0] i_f2_anchor,
    input logic      [    APPEND_W-1:0] i_f2_pops,
    input logic                         i_append_wr,
    input logic      [  QUEUE_BITS-1:0] i_append_wr_queue,
    input logic      [    APPEND_W-1:0] i_append_wr_count,
    input logic                         i_cand_valid,
    input logic      [CHANNEL_BITS-1:0] i_cand_channel,
    input logic                         i_cand_fetched,
    input gap_head_t                    i_cand_head,
    input logic      [    APPEND_W-1:0] i_cand_appends
);

  localparam logic [QUEUE_BITS-1:0] DISCARD = QUEUE_BITS'(QUEUES - 1);
  localparam logic [NODE_W-1:0] ANCHOR_FIRST = NODE_W'(NODES - QUEUES);

  // each queue's anchor and counts, as the pops and appends leave them
  logic [QUEUES-1:0][NODE_W-1:0] anchor_r;
  logic [QUEUES-1:0][APPEND_W-1:0] pops_r;
  logic [QUEUES-1:0][APPEND_W-1:0] appends_r;
  logic [NODE_W-1:0] pop_anchor;
  logic [APPEND_W-1:0] pop_pops;
  logic [APPEND_W-1:0] pop_appends;
  logic [NODE_W-1:0] wake_anchor;
  logic [APPEND_W-1:0] wake_pops;
  logic [APPEND_W-1:0] wake_appends;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int queue = 0; queue < QUEUES; queue++) begin
        anchor_r[queue]  <= ANCHOR_FIRST + NODE_W'(queue);
        pops_r[queue]    <= '0;
        appends_r[queue] <= '0;
      end
    end else begin
      if (i_pop) begin
        anchor_r[i_pop_queue] <= i_pop_head.link.node;
        pops_r[i_pop_queue]   <= pops_r[i_pop_queue] + 1'b1;
      end
      if (i_wake) appends_r[i_wake_queue] <= i_wake_appends;
    end
  end

  assign pop_anchor = anchor_r[i_pop_queue];
  assign pop_pops = pops_r[i_pop_queue];
  assign pop_appends = appends_r[i_pop_queue];
  assign wake_anchor = anchor_r[i_wake_queue];
  assign wake_pops = pops_r[i_wake_queue];
  assign wake_appends = appends_r[i_wake_queue];

  // a pop takes the element linked behind the queue's anchor, and only from a queue that holds one
  a_pop_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_pop || ((i_pop_head.anchor == pop_anchor) && (i_pop_head.pops == pop_pops)));

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || (pop_pops != pop_appends));

  // an append to an idle queue is linked at its anchor
  a_install_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_install || ((i_wake_anchor == wake_anchor) && (wake_pops == wake_appends)));

  a_append_grows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_wake || ((i_wake_appends - wake_pops) > (wake_appends - wake_pops)));

  // the discard queue's registers
  a_discard_anchor :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_discard_anchor == anchor_r[DISCARD]) && (i_discard_pops == pops_r[DISCARD]));

  a_discard_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_head_valid[DISCARD] || ((i_discard_head.anchor == anchor_r[DISCARD]) &&
      (i_discard_head.pops == pops_r[DISCARD])));

  // Invariants of the head pipeline. Every channel row that the walk has written holds the
  // queue's anchor and counts. A queue has a head, a fetch in flight, news not yet fetched, or
  // nothing to release, and a head or a landing fetch names the queue's anchor and pop count.
  logic [QUEUES-1:0][APPEND_W-1:0] backlog;
  logic rows_wrong;
  logic flags_wrong;
  logic heads_wrong;
  logic stages_wrong;

  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      backlog[queue] = appends_r[queue] - pops_r[queue];
    end
  end

  always_comb begin
    rows_wrong = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!i_init_wr || (channel < 32'(i_init_channel))) begin
        if ((i_anchor_rows[channel] != anchor_r[channel]) ||
            (i_fetch_pops_rows[channel] != pops_r[channel]) ||
            (i_pipeline_pops_rows[channel] != pops_r[channel]) ||
            (i_fetch_appends_rows[channel] != appends_r[channel]) ||
            (i_cand_appends_rows[channel] != appends_r[channel])) begin
          rows_wrong = 1'b1;
        end
      end
    end
  end

  always_comb begin
    flags_wrong = 1'b0;
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (i_fetching[queue] != ((i_f1_valid && (i_f1_queue == QUEUE_BITS'(queue))) ||
                                (i_f2_valid && (i_f2_queue == QUEUE_BITS'(queue))))) begin
        flags_wrong = 1'b1;
      end
      if (i_head_valid[queue] && (i_fetching[queue] || (backlog[queue] == '0))) flags_wrong = 1'b1;
      if (!i_head_valid[queue] && !i_fetching[queue] && !i_wake_flags[queue] &&
          (backlog[queue] != '0)) begin
        flags_wrong = 1'b1;
      end
      if (32'(backlog[queue]) > NODES - QUEUES) flags_wrong = 1'b1;
    end
    if (i_f1_valid && i_f2_valid && (i_f1_queue == i_f2_queue)) flags_wrong = 1'b1;
  end

  always_comb begin
    heads_wrong = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      gap_head_t head;
      head = i_head_fetched[channel] ? i_fetched_heads[channel] : i_installed_heads[channel];
      if (i_head_valid[channel] && ((head.anchor != anchor_r[channel]) ||
                                    (head.pops != pops_r[channel]))) begin
        heads_wrong = 1'b1;
      end
    end
    if (i_head_valid[DISCARD] && ((i_discard_head.anchor != anchor_r[DISCARD]) ||
                                  (i_discard_head.pops != pops_r[DISCARD]))) begin
      heads_wrong = 1'b1;
    end
    if (i_cand_valid && (!i_head_valid[i_cand_channel] ||
                         (i_cand_fetched != i_head_fetched[i_cand_channel]) ||
                         (i_cand_head.anchor != anchor_r[i_cand_channel]) ||
                         (i_cand_head.pops != pops_r[i_cand_channel]) ||
                         (i_cand_appends != appends_r[i_cand_channel]))) begin
      heads_wrong = 1'b1;
    end
  end

  always_comb begin
    stages_wrong = 1'b0;
    if (i_f1_valid && (i_f1_queue != DISCARD) && ((i_f1_anchor_rd != anchor_r[i_f1_queue]) ||
        (i_f1_pops_rd != pops_r[i_f1_queue]) || (!(i_append_wr &&
        (i_append_wr_queue == i_f1_queue)) && (i_f1_appends_rd != appends_r[i_f1_queue])))) begin
      stages_wrong = 1'b1;
    end
    if (i_f2_valid && ((i_f2_anchor != anchor_r[i_f2_queue]) ||
                       (i_f2_pops != pops_r[i_f2_queue]) || (backlog[i_f2_queue] == '0))) begin
      stages_wrong = 1'b1;
    end
    if (i_append_wr && (i_append_wr_count != appends_r[i_append_wr_queue])) stages_wrong = 1'b1;
  end

  a_rows_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rows_wrong);

  a_flags_consistent :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !flags_wrong);

  a_heads_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !heads_wrong);

  a_stages_current :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !stages_wrong);

  // a group's gate is open in every cycle in which one of its flags changes
  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    a_group_open :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_group_write[group] || (i_group_state_nxt[group] == i_group_state_r[group]));
  end

  // a popped node becomes the anchor of its own queue only
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue
    a_anchor_unshared :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_pop || (i_pop_queue == QUEUE_BITS'(queue)) ||
        (i_pop_head.link.node != anchor_r[queue]));
  end

endmodule
