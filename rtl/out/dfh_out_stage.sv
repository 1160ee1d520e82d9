module dfh_out_stage
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // popped elements from the release engine
    input  logic                            i_rel_valid,
    input  rel_entry_t                      i_rel,
    input  logic       [DIRECT_COUNT_W-1:0] i_older_direct,
    output logic       [   NUM_CLASSES-1:0] o_rel_room,

    // a direct entry has left
    input logic                 i_direct_leave,
    input logic [CHANNEL_W-1:0] i_direct_leave_channel,

    // staging heads
    output logic       [NUM_CLASSES-1:0] o_head_valid,
    output rel_entry_t [NUM_CLASSES-1:0] o_head,
    output logic       [NUM_CLASSES-1:0] o_head_waiting,
    input  logic       [NUM_CLASSES-1:0] i_pop
);

  localparam int SLOT_W = $clog2(STAGE_DEPTH);
  localparam int FILL_W = $clog2(STAGE_DEPTH + 1);
  localparam int RECORD_SLOT_W = $clog2(STAGE_RECORDS);
  localparam int RECORD_FILL_W = $clog2(STAGE_RECORDS + 1);

  // an entry without its record
  typedef struct packed {
    elem_kind_e           elem_kind;
    logic [CELL_W-1:0]    first_cell;
    logic [CHANNEL_W-1:0] channel;
    logic [CLASS_W-1:0]   class_id;
    logic                 dest_stream;
    logic                 dest_ring;
    logic [RING_W-1:0]    ring;
  } stage_entry_t;

  stage_entry_t [NUM_CLASSES-1:0][STAGE_DEPTH-1:0] rel_r;
  logic [NUM_CLASSES-1:0][STAGE_DEPTH-1:0][DIRECT_COUNT_W-1:0] older_r;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] wr_slot_r;
  logic [NUM_CLASSES-1:0][SLOT_W-1:0] rd_slot_r;
  logic [NUM_CLASSES-1:0][FILL_W-1:0] count_r;
  logic [NUM_CLASSES-1:0][FILL_W-1:0] count_nxt;
  logic [NUM_CLASSES-1:0] room_r;

  elem_record_t [NUM_CLASSES-1:0][STAGE_RECORDS-1:0] record_r;
  logic [NUM_CLASSES-1:0][RECORD_SLOT_W-1:0] record_wr_r;
  logic [NUM_CLASSES-1:0][RECORD_SLOT_W-1:0] record_rd_r;
  logic [NUM_CLASSES-1:0][RECORD_FILL_W-1:0] record_count_r;
  logic [NUM_CLASSES-1:0][RECORD_FILL_W-1:0] record_count_nxt;
  logic [NUM_CLASSES-1:0] record_room_r;

  logic [NUM_CLASSES-1:0] push;
  logic [NUM_CLASSES-1:0] record_push;
  logic [NUM_CLASSES-1:0] record_pop;
  stage_entry_t pushed;

  always_comb begin
    pushed.elem_kind   = i_rel.elem_kind;
    pushed.first_cell  = i_rel.first_cell;
    pushed.channel     = i_rel.channel;
    pushed.class_id    = i_rel.class_id;
    pushed.dest_stream = i_rel.dest_stream;
    pushed.dest_ring   = i_rel.dest_ring;
    pushed.ring        = i_rel.ring;
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      push[c] = i_rel_valid && (i_rel.class_id == CLASS_W'(c));
      record_push[c] = push[c] && (i_rel.elem_kind != ELEM_HELD);
      record_pop[c] = i_pop[c] && (rel_r[c][rd_slot_r[c]].elem_kind != ELEM_HELD);
      count_nxt[c] = count_r[c] + FILL_W'(push[c]) - FILL_W'(i_pop[c]);
      record_count_nxt[c] = record_count_r[c] + RECORD_FILL_W'(record_push[c]) -
          RECORD_FILL_W'(record_pop[c]);
    end
  end

  // pointers and room
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_slot_r <= '0;
      rd_slot_r <= '0;
      count_r   <= '0;
      room_r    <= '1;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (push[c]) begin
          wr_slot_r[c] <= wr_slot_r[c] + 1'b1;
        end
        if (i_pop[c]) begin
          rd_slot_r[c] <= rd_slot_r[c] + 1'b1;
        end
        count_r[c] <= count_nxt[c];
        room_r[c]  <= (count_nxt[c] <= FILL_W'(STAGE_DEPTH - STAGE_ROOM));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      record_wr_r    <= '0;
      record_rd_r    <= '0;
      record_count_r <= '0;
      record_room_r  <= '1;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (record_push[c]) begin
          record_wr_r[c] <= record_wr_r[c] + 1'b1;
        end
        if (record_pop[c]) begin
          record_rd_r[c] <= record_rd_r[c] + 1'b1;
        end
        record_count_r[c] <= record_count_nxt[c];
        record_room_r[c]  <= (record_count_nxt[c] <= RECORD_FILL_W'(STAGE_RECORDS - STAGE_ROOM));
      end
    end
  end

  assign o_rel_room = room_r & record_room_r;

  // slots
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int s = 0; s < STAGE_DEPTH; s++) begin
        if (i_direct_leave && (rel_r[c][s].channel == i_direct_leave_channel)
            && (older_r[c][s] != DIRECT_ZERO)) begin
          older_r[c][s] <= direct_step_down(older_r[c][s]);
        end
      end
      if (push[c]) begin
        rel_r[c][wr_slot_r[c]]   <= pushed;
        older_r[c][wr_slot_r[c]] <= i_older_direct;
      end
      if (record_push[c]) begin
        record_r[c][record_wr_r[c]] <= i_rel.content;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_head_valid[c]       = (count_r[c] != '0);
      o_head[c]             = '0;
      o_head[c].elem_kind   = rel_r[c][rd_slot_r[c]].elem_kind;
      o_head[c].first_cell  = rel_r[c][rd_slot_r[c]].first_cell;
      o_head[c].channel     = rel_r[c][rd_slot_r[c]].channel;
      o_head[c].class_id    = rel_r[c][rd_slot_r[c]].class_id;
      o_head[c].dest_stream = rel_r[c][rd_slot_r[c]].dest_stream;
      o_head[c].dest_ring   = rel_r[c][rd_slot_r[c]].dest_ring;
      o_head[c].ring        = rel_r[c][rd_slot_r[c]].ring;
      o_head[c].content     = record_r[c][record_rd_r[c]];
      o_head_waiting[c]     = (older_r[c][rd_slot_r[c]] != DIRECT_ZERO);
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (STAGE_DEPTH == (1 << SLOT_W))
    else $fatal(1, "dfh_out_stage: STAGE_DEPTH must be a power of two");
    assert (STAGE_RECORDS == (1 << RECORD_SLOT_W))
    else $fatal(1, "dfh_out_stage: STAGE_RECORDS must be a power of two");
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    // the engine pops on a registered room, so an entry may follow one cycle after room fell
    property p_pop_on_room;
      @(posedge i_clk) disable iff (!i_rst_n) push[c] |-> (o_rel_room[c] || $past(
          o_rel_room[c]
      ));
    endproperty
    a_pop_on_room :
    assert property (p_pop_on_room);

    property p_no_overflow;
      @(posedge i_clk) disable iff (!i_rst_n) push[c] |-> (count_r[c] < FILL_W'(STAGE_DEPTH));
    endproperty
    a_no_overflow :
    assert property (p_no_overflow);

    property p_no_record_overflow;
      @(posedge i_clk) disable iff (!i_rst_n)
      record_push[c] |-> (record_count_r[c] < RECORD_FILL_W'(STAGE_RECORDS));
    endproperty
    a_no_record_overflow :
    assert property (p_no_record_overflow);

    // a marker or control element at the head finds its record
    property p_record_head;
      @(posedge i_clk) disable iff (!i_rst_n) record_pop[c] |-> (record_count_r[c] != '0);
    endproperty
    a_record_head :
    assert property (p_record_head);

    property p_pop_valid;
      @(posedge i_clk) disable iff (!i_rst_n) i_pop[c] |-> o_head_valid[c];
    endproperty
    a_pop_valid :
    assert property (p_pop_valid);
  end

  property p_known_kind;
    @(posedge i_clk) disable iff (!i_rst_n) i_rel_valid |-> (i_rel.elem_kind != ELEM_NONE);
  endproperty
  a_known_kind :
  assert property (p_known_kind);
`endif

endmodule
