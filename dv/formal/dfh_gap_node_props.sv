module dfh_gap_node_props
  import dfh_pkg::*;
  import dfh_gap_pkg::*;
#(
    parameter int QUEUES     = NUM_QUEUES,
    parameter int NODES      = NUM_NODES,
    parameter int QUEUE_BITS = QUEUE_W
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic                       i_link_wr,
    input logic      [    NODE_W-1:0] i_link_wr_node,
    input gap_link_t                  i_link_wr_data,
    input logic                       i_node_take,
    input logic      [    NODE_W-1:0] i_node,
    input logic                       i_pop,
    input logic      [QUEUE_BITS-1:0] i_pop_queue,
    input logic      [    NODE_W-1:0] i_pop_anchor,
    input logic      [    ELEM_W-1:0] i_pop_elem
);

  localparam int ANCHOR_FIRST = NODES - QUEUES;

  // links as written, nodes handed out and not yet returned, and each queue's anchor
  gap_link_t link_r[NODES];
  logic [NODES-1:0] linked_r;
  logic [NODES-1:0] used_r;
  logic [NODE_W-1:0] anchor_r[QUEUES];
  logic [NODE_W-1:0] pop_anchor;
  gap_link_t pop_link;

  assign pop_anchor = anchor_r[i_pop_queue];
  assign pop_link   = link_r[pop_anchor];

  always_ff @(posedge i_clk) begin
    if (i_link_wr) link_r[i_link_wr_node] <= i_link_wr_data;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int node = 0; node < NODES; node++) begin
        used_r[node]   <= (node >= ANCHOR_FIRST);
        linked_r[node] <= 1'b0;
      end
      for (int queue = 0; queue < QUEUES; queue++) begin
        anchor_r[queue] <= NODE_W'(ANCHOR_FIRST + queue);
      end
    end else begin
      if (i_pop) begin
        used_r[pop_anchor]    <= 1'b0;
        anchor_r[i_pop_queue] <= pop_link.node;
      end
      if (i_node_take) begin
        used_r[i_node]   <= 1'b1;
        linked_r[i_node] <= 1'b0;
      end
      if (i_link_wr) linked_r[i_link_wr_node] <= 1'b1;
    end
  end

  // nodes leave the free pool unused and come back from a queue's anchor
  a_take_unused :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_node_take || !used_r[i_node]);

  // a link joins nodes in use, or the node taken in the same cycle
  a_link_used :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_link_wr || ((used_r[i_link_wr_node] || (i_node_take && (i_node == i_link_wr_node))) &&
      (used_r[i_link_wr_data.node] || (i_node_take && (i_node == i_link_wr_data.node)))));

  // every pop walks its queue's chain from the anchor, one link at a time
  a_pop_chain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_pop || ((i_pop_anchor == pop_anchor) && linked_r[pop_anchor] && used_r[pop_anchor] &&
      (i_pop_elem == pop_link.elem) && used_r[pop_link.node]));

endmodule
