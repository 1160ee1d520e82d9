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
    input  logic [NUM_GROUPS-1:0] i_cmd_groups,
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

  // queue heads
  logic [NUM_QUEUES-1:0] head_valid;
  logic [NUM_QUEUES-1:0] head_held;
  logic [NUM_QUEUES-1:0] head_written;
  logic queue_busy;

  // class picks and the candidate
  logic [NUM_CHANNELS-1:0] ready;
  logic [NUM_CLASSES-1:0][NUM_CHANNELS-1:0] class_request;
  logic [NUM_CLASSES-1:0][CHANNEL_W-1:0] class_ptr_r;
  logic [NUM_CLASSES-1:0] class_pick_valid;
  logic [NUM_CLASSES-1:0][CHANNEL_W-1:0] class_pick;
  logic pick_valid;
  logic [CLASS_W-1:0] pick_class;
  logic [CHANNEL_W-1:0] pick_channel;
  logic cand_valid;
  logic [CHANNEL_W-1:0] cand_channel;
  logic [CLASS_W-1:0] cand_class_r;

  // issue
  logic class_ok;
  logic channel_issue;
  logic discard_ready;
  logic discard_turn;
  logic last_discard_r;
  logic pop;
  logic [QUEUE_W-1:0] pop_queue;
  // the pop count of the head stays in the queue
  /* verilator lint_off UNUSEDSIGNAL */
  gap_head_t pop_head;
  /* verilator lint_on UNUSEDSIGNAL */
  elem_kind_e pop_kind;
  logic deq_push;
  logic deq_room;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(DEQ_DEPTH+1)-1:0] deq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // release entry register
  logic rel_valid_r;
  elem_kind_e rel_kind_r;
  logic [CELL_W-1:0] rel_cell_r;
  logic [CHANNEL_W-1:0] rel_channel_r;
  logic [CLASS_W-1:0] rel_class_r;

  dfh_gap_rel_queue u_queue (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_init_wr        (i_init_wr),
      .i_init_channel   (i_init_channel),
      .i_test_mode      (i_test_mode),
      .i_group_gating   (i_group_gating),
      .i_cmd_groups     (i_cmd_groups),
      .o_group_clk_en   (o_group_clk_en),
      .o_busy           (queue_busy),
      .i_wake           (i_wake),
      .i_wake_queue     (i_wake_queue),
      .i_wake_link      (i_wake_link),
      .i_wake_anchor    (i_wake_anchor),
      .i_wake_pops      (i_wake_pops),
      .i_wake_appends   (i_wake_appends),
      .i_discard_appends(i_discard_appends),
      .i_rd_valid       (i_rd_valid),
      .i_rd_channel     (i_rd_channel),
      .o_rd_pops        (o_rd_pops),
      .o_link_rd        (o_link_rd),
      .o_link_rd_node   (o_link_rd_node),
      .i_link_rd_data   (i_link_rd_data),
      .o_written_cell   (o_written_cell),
      .i_written        (i_written),
      .o_head_valid     (head_valid),
      .o_head_held      (head_held),
      .o_head_written   (head_written),
      .i_head_rd        (pick_valid),
      .i_head_rd_channel(pick_channel),
      .o_cand_valid     (cand_valid),
      .o_cand_channel   (cand_channel),
      .i_pop_channel    (channel_issue),
      .i_pop_discard    (discard_turn),
      .o_pop_head       (pop_head)
  );

  // class picks, leaving out the candidate so that a channel can pop every cycle
  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      ready[channel] = head_valid[channel] && (!head_held[channel] || head_written[channel]) &&
          !i_direct_busy[channel];
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        class_request[class_index][channel] = ready[channel] &&
            (i_class[channel] == CLASS_W'(class_index)) &&
            !(cand_valid && (cand_channel == CHANNEL_W'(channel)));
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
      cand_class_r <= '0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        class_ptr_r[class_index] <= '0;
      end
    end else begin
      if (pick_valid) begin
        cand_class_r <= pick_class;
      end
      if (channel_issue) begin
        class_ptr_r[cand_class_r] <= cand_channel + 1'b1;
      end
    end
  end

  // issue, room and busy checked again in the popping cycle
  assign class_ok = cand_valid && i_rel_room[cand_class_r] && !i_direct_busy[cand_channel] &&
      head_valid[QUEUE_W'(cand_channel)] && (!head_held[QUEUE_W'(cand_channel)] || deq_room);

  // the discard queue takes every other pop when both want one
  assign discard_ready = head_valid[DISCARD_QUEUE] &&
      (!head_held[DISCARD_QUEUE] || (head_written[DISCARD_QUEUE] && deq_room));
  assign discard_turn = discard_ready && (!class_ok || !last_discard_r);
  assign channel_issue = class_ok && !discard_turn;
  assign pop = channel_issue || discard_turn;
  assign pop_queue = discard_turn ? DISCARD_QUEUE : QUEUE_W'(cand_channel);
  assign pop_kind = elem_kind_of(pop_head.link.elem);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_discard_r <= 1'b0;
    end else if (pop) begin
      last_discard_r <= discard_turn;
    end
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
  assign o_dest_channel = cand_channel;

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
        rel_channel_r <= cand_channel;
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
  assign o_busy = queue_busy || rel_valid_r || o_deq_valid;

  assign o_popped = pop;
  assign o_popped_queue = pop_queue;
  assign o_popped_elem = pop_head.link.elem;

`ifndef SYNTHESIS
  property p_pop_not_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
    channel_issue |-> !i_direct_busy[cand_channel] && i_rel_room[cand_class_r];
  endproperty
  a_pop_not_busy :
  assert property (p_pop_not_busy);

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

  property p_deq_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) deq_push |-> deq_room;
  endproperty
  a_deq_push_room :
  assert property (p_deq_push_room);

  // an idle engine with no append keeps its state
  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_wake) |=> $stable(
        {class_ptr_r, cand_class_r, last_discard_r, o_deq_valid}
    ) && $stable(
        {rel_valid_r, rel_kind_r, rel_cell_r, rel_channel_r, rel_class_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
