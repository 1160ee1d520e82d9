module dfh_gap_rel_queue_props
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
#(
    parameter int QUEUES     = NUM_QUEUES,
    parameter int NODES      = NUM_NODES,
    parameter int QUEUE_BITS = QUEUE_W,
    parameter int GROUPS     = NUM_GROUPS,
    parameter int STATE_W    = 6 * CHANNELS_PER_GROUP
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
    input logic [GROUPS-1:0][STATE_W-1:0] i_group_state_r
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
