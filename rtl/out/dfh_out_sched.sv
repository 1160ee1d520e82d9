module dfh_out_sched
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // class queue heads
    input  logic       [NUM_CLASSES-1:0] i_head_valid,
    input  dlv_entry_t [NUM_CLASSES-1:0] i_head,
    output logic       [NUM_CLASSES-1:0] o_pop,
    input  logic       [NUM_CLASSES-1:0] i_head_wait,

    // release staging heads that may leave, and those that need rows
    input  logic [NUM_CLASSES-1:0] i_rel_ready,
    input  logic [NUM_CLASSES-1:0] i_rel_rows,
    output logic [NUM_CLASSES-1:0] o_rel_pop,

    // packets presented by the ports
    input logic [NUM_PORTS-1:0]            i_port_valid,
    input logic [NUM_PORTS-1:0][TAG_W-1:0] i_port_tag,

    // arrivals, and the tracker a new quiesce gets
    input  logic          [NUM_CLASSES-1:0] i_arrive,
    input  logic                            i_arrive_quiesce,
    output quiesce_mark_t                   o_arrive_mark,

    // room behind the scheduler
    input logic i_entry_room,
    input logic i_read_room,

    // minimum share per class and the beats that left
    input logic [NUM_CLASSES-1:0][7:0] i_class_share,
    input logic                        i_beat,
    input logic [    CLASS_W-1:0]      i_beat_class
);

  localparam int SERVED_W = 9;

  logic [SHARE_WINDOW_W-1:0] window_beats_r;
  logic [NUM_CLASSES-1:0][SERVED_W-1:0] served_r;

  logic [NUM_CLASSES-1:0] live_eligible;
  logic [NUM_CLASSES-1:0] rel_eligible;
  logic [NUM_CLASSES-1:0] eligible;
  logic [NUM_CLASSES-1:0][HELD_W-1:0] held_r;
  logic [QUIESCE_TRACKERS-1:0] tracker_busy_r;
  logic [QUIESCE_TRACKERS-1:0][NUM_CLASSES-1:0][HELD_W-1:0] tracker_left_r;
  logic tracker_free;
  logic [TRACKER_W-1:0] free_index;
  logic [NUM_CLASSES-1:0] arrival_quiesce;
  quiesce_mark_t [NUM_CLASSES-1:0] head_mark;
  logic [NUM_CLASSES-1:0] older_left;
  logic [NUM_CLASSES-1:0] boosted;
  logic [NUM_CLASSES-1:0] candidates;

  // entries queued per class, not yet taken
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        held_r[c] <= held_r[c] + HELD_W'(i_arrive[c]) - HELD_W'(o_pop[c]);
      end
    end
  end

  // a quiesce waits until every entry that arrived before it has been taken. the
  // command register allows one quiesce at a time, so a free tracker is asserted
  always_comb begin
    tracker_free = 1'b0;
    free_index   = '0;
    for (int t = QUIESCE_TRACKERS - 1; t >= 0; t--) begin
      if (!tracker_busy_r[t]) begin
        tracker_free = 1'b1;
        free_index   = TRACKER_W'(t);
      end
    end
  end

  assign o_arrive_mark.tracked = tracker_free;
  assign o_arrive_mark.index = free_index;
  assign arrival_quiesce = i_arrive_quiesce ? i_arrive : '0;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      head_mark[c]  = quiesce_mark_t'(i_head[c].seq);
      older_left[c] = 1'b0;
      for (int d = 0; d < NUM_CLASSES; d++) begin
        if (d != c) begin
          if (head_mark[c].tracked) begin
            older_left[c] = older_left[c] || (tracker_left_r[head_mark[c].index][d] != '0);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tracker_busy_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (o_pop[c] && (i_head[c].kind == ITEM_QUIESCE) && head_mark[c].tracked) begin
          tracker_busy_r[head_mark[c].index] <= 1'b0;
        end
      end
      if ((arrival_quiesce != '0) && tracker_free) begin
        tracker_busy_r[free_index] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < QUIESCE_TRACKERS; t++) begin
      for (int d = 0; d < NUM_CLASSES; d++) begin
        if (o_pop[d] && (tracker_left_r[t][d] != '0)) begin
          tracker_left_r[t][d] <= tracker_left_r[t][d] - 1'b1;
        end
      end
    end
    if ((arrival_quiesce != '0) && tracker_free) begin
      for (int d = 0; d < NUM_CLASSES; d++) begin
        tracker_left_r[free_index][d] <= arrival_quiesce[d] ? '0 : held_r[d] - HELD_W'(o_pop[d]);
      end
    end
  end

  // a packet entry waits for its own packet at its port
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      live_eligible[c] = i_head_valid[c] && i_entry_room && !i_head_wait[c];
      if (i_head[c].kind == ITEM_PACKET) begin
        live_eligible[c] = live_eligible[c] && i_read_room && i_port_valid[i_head[c].port]
            && (i_port_tag[i_head[c].port] == i_head[c].tag);
      end
      if (i_head[c].kind == ITEM_QUIESCE) begin
        live_eligible[c] = live_eligible[c] && !older_left[c];
      end
      rel_eligible[c] = i_rel_ready[c] && i_entry_room && (!i_rel_rows[c] || i_read_room);
      eligible[c] = live_eligible[c] || rel_eligible[c];
      boosted[c] = eligible[c] && (served_r[c] < SERVED_W'(i_class_share[c]));
    end
  end

  // classes short of their share first, then strict priority, and live work before release
  assign candidates = (boosted != '0) ? boosted : eligible;

  always_comb begin
    o_pop = '0;
    o_rel_pop = '0;
    for (int c = NUM_CLASSES - 1; c >= 0; c--) begin
      if (candidates[c]) begin
        o_pop = '0;
        o_rel_pop = '0;
        o_pop[c] = live_eligible[c];
        o_rel_pop[c] = !live_eligible[c];
      end
    end
  end

  // beats served per class in the current window of 256
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_beats_r <= '0;
      served_r       <= '0;
    end else if (i_beat) begin
      window_beats_r <= window_beats_r + 1'b1;
      if (window_beats_r == '1) begin
        served_r <= '0;
      end else if (served_r[i_beat_class] != '1) begin
        served_r[i_beat_class] <= served_r[i_beat_class] + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  property p_tracker_free;
    @(posedge i_clk) disable iff (!i_rst_n) (arrival_quiesce != '0) |-> tracker_free;
  endproperty
  a_tracker_free :
  assert property (p_tracker_free);

  property p_one_pop;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {o_pop, o_rel_pop}
    );
  endproperty
  a_one_pop :
  assert property (p_one_pop);

  property p_pop_eligible;
    @(posedge i_clk) disable iff (!i_rst_n) ((o_pop & ~live_eligible) | (o_rel_pop & ~eligible)) == '0;
  endproperty
  a_pop_eligible :
  assert property (p_pop_eligible);

  property p_rel_pop_eligible;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rel_pop & ~rel_eligible) == '0;
  endproperty
  a_rel_pop_eligible :
  assert property (p_rel_pop_eligible);
`endif

endmodule
