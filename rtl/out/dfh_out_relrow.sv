module dfh_out_relrow
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // release row port
    input  logic                      i_relrow_valid,
    output logic                      o_relrow_ready,
    input  logic         [CELL_W-1:0] i_relrow_cell,
    input  item_header_t              i_relrow_header,
    input  logic         [ ROW_W-1:0] i_relrow_data,
    input  logic                      i_relrow_last,

    // oldest row, read into the window
    output logic             o_row_valid,
    output logic [ROW_W-1:0] o_row_data,
    output logic             o_row_last,
    input  logic             i_row_take,

    // first row of the next packet not yet selected, trimmed against the next sequence
    output logic                       o_cand_valid,
    output logic         [ CELL_W-1:0] o_cand_cell,
    output item_header_t               o_cand_header,
    output logic         [  SEQ_W-1:0] o_cand_seq,
    output logic         [COUNT_W-1:0] o_cand_head_skip,
    output logic         [  SEQ_W-1:0] o_cand_count,
    output logic         [  SEQ_W-1:0] o_cand_end,
    output logic         [COUNT_W-1:0] o_cand_drop,
    input  logic                       i_cand_select,

    // entries selected in the previous cycle move the next sequence of their channel
    input logic                 i_sel_valid,
    input logic                 i_sel_held,
    input logic                 i_sel_marker,
    input logic [CHANNEL_W-1:0] i_sel_channel,
    input logic [    SEQ_W-1:0] i_sel_seq,
    input logic [    SEQ_W-1:0] i_sel_count,
    input logic [    SEQ_W-1:0] i_sel_end,

    // released marker trimmed against the next sequence, three cycles after its selection
    output logic [SEQ_W-1:0] o_mark_from,
    output logic [SEQ_W-1:0] o_mark_end
);

  localparam int SLOT_W = $clog2(RELROW_SLOTS);
  localparam int INPUT_DEPTH = 2;
  localparam int INPUT_W = $clog2(INPUT_DEPTH);
  localparam int INPUT_COUNT_W = $clog2(INPUT_DEPTH + 1);

  typedef struct packed {
    logic [CELL_W-1:0] first_cell;
    item_header_t header;
    logic [ROW_W-1:0] data;
    logic last;
  } input_row_t;

  typedef struct packed {
    logic [CELL_W-1:0] first_cell;
    item_header_t header;
    logic [SEQ_W-1:0] end_seq;
    logic [ROW_W-1:0] data;
    logic last;
    logic first;
  } slot_t;

  slot_t [RELROW_SLOTS-1:0] slot_r;
  slot_t [RELROW_SLOTS-1:0] slot_nxt;
  logic [RELROW_SLOTS-1:0] valid_r;
  logic [RELROW_SLOTS-1:0] valid_nxt;
  logic [RELROW_SLOTS-1:0] selected_r;
  logic [RELROW_SLOTS-1:0] selected_nxt;
  logic [RELROW_SLOTS-1:0][SEQ_W-1:0] next_r;
  logic [RELROW_SLOTS-1:0][SEQ_W-1:0] next_nxt;
  logic [RELROW_SLOTS-1:0] loaded_r;
  logic [RELROW_SLOTS-1:0] loaded_nxt;
  logic after_last_r;

  input_row_t [INPUT_DEPTH-1:0] input_r;
  logic [INPUT_W-1:0] input_wr_r;
  logic [INPUT_W-1:0] input_rd_r;
  logic [INPUT_COUNT_W-1:0] input_count_r;
  logic [INPUT_COUNT_W-1:0] input_count_nxt;
  logic input_ready_r;
  logic input_write;
  logic input_valid;
  input_row_t input_head;

  logic push;
  slot_t push_slot;
  logic [32:0] push_low;
  logic [31:0] push_high_next;
  logic [32:0] sel_low;
  logic [31:0] sel_high;
  logic [31:0] sel_high_carry;
  logic marker_read;
  logic write_valid_r;
  logic write_held_r;
  logic write_marker_r;
  logic [CHANNEL_W-1:0] write_channel_r;
  logic [SEQ_W-1:0] write_seq_r;
  logic [31:0] write_low_r;
  logic write_carry_r;
  logic [31:0] write_high_r;
  logic [31:0] write_high_carry_r;
  logic [SEQ_W-1:0] write_end_r;
  logic [SEQ_W-1:0] sum_end;
  logic [SEQ_W-1:0] write_value;
  logic [SEQ_W-1:0] mark_next;
  logic mark_below;
  logic mark_straddle;
  logic [SEQ_W-1:0] mark_from_r;
  logic [SEQ_W-1:0] mark_end_r;
  logic cand_blocked;
  logic [SEQ_W-1:0] table_data;
  logic forward_valid_r;
  logic [CHANNEL_W-1:0] forward_channel_r;
  logic [SEQ_W-1:0] forward_value_r;
  logic [RELROW_SLOTS-1:0][SEQ_W-1:0] base_next;
  logic [RELROW_SLOTS-1:0] candidate;
  logic [SLOT_W-1:0] cand_slot;
  logic [SEQ_W-1:0] cand_next;

  // trim
  logic all_below;
  logic straddle;
  logic [COUNT_W:0] extra;

  // Rows from dfh_buf land in flops, and the ready comes from a flop, so that no path runs
  // through logic of both units.
  assign o_relrow_ready = input_ready_r;
  assign input_write = i_relrow_valid && input_ready_r;
  assign input_valid = (input_count_r != '0);
  assign input_head = input_r[input_rd_r];
  assign input_count_nxt = input_count_r + INPUT_COUNT_W'(input_write) - INPUT_COUNT_W'(push);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_wr_r    <= '0;
      input_rd_r    <= '0;
      input_count_r <= '0;
      input_ready_r <= 1'b1;
    end else begin
      input_wr_r    <= input_wr_r + input_write;
      input_rd_r    <= input_rd_r + push;
      input_count_r <= input_count_nxt;
      input_ready_r <= (input_count_nxt != INPUT_COUNT_W'(INPUT_DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (input_write) begin
      input_r[input_wr_r] <= '{
          first_cell: i_relrow_cell,
          header: i_relrow_header,
          data: i_relrow_data,
          last: i_relrow_last
      };
    end
  end

  // A selected marker reads the next sequence of its channel in the cycle after its selection,
  // and the row push waits that cycle because the table has one read port.
  assign marker_read = i_sel_valid && i_sel_marker;
  assign push = input_valid && (!valid_r[RELROW_SLOTS-1] || i_row_take) && !marker_read;

  // the end of the packet is added in halves that run side by side
  assign push_low = {1'b0, input_head.header.seq[31:0]} + 33'(input_head.header.count);
  assign push_high_next = input_head.header.seq[63:32] + 1'b1;

  always_comb begin
    push_slot = '0;
    push_slot.first_cell = input_head.first_cell;
    push_slot.header = input_head.header;
    push_slot.end_seq = {
      push_low[32] ? push_high_next : input_head.header.seq[63:32], push_low[31:0]
    };
    push_slot.data = input_head.data;
    push_slot.last = input_head.last;
    push_slot.first = after_last_r;
  end

  // next sequence per channel, in selection order. the end of a marker or direct entry is
  // added in two halves over the two cycles after its selection, and a held packet of the
  // channel waits for it. the end of a held packet comes from its trim and is forwarded
  assign sel_low = {1'b0, i_sel_seq[31:0]} + {1'b0, i_sel_count[31:0]};
  assign sel_high = i_sel_seq[63:32] + i_sel_count[63:32];
  assign sel_high_carry = i_sel_seq[63:32] + i_sel_count[63:32] + 32'd1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_sel_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sel_valid) begin
      write_held_r       <= i_sel_held;
      write_marker_r     <= i_sel_marker;
      write_channel_r    <= i_sel_channel;
      write_seq_r        <= i_sel_seq;
      write_low_r        <= sel_low[31:0];
      write_carry_r      <= sel_low[32];
      write_high_r       <= sel_high;
      write_high_carry_r <= sel_high_carry;
      write_end_r        <= i_sel_end;
    end
  end

  assign sum_end = {write_carry_r ? write_high_carry_r : write_high_r, write_low_r};

  // A marker below the next sequence leaves it where it is, and one that straddles it starts
  // there. The selection one cycle ahead was not yet in the table when it was read.
  assign mark_next = (forward_valid_r && (forward_channel_r == write_channel_r)) ? forward_value_r
      : table_data;
  assign mark_below = (mark_next[63:32] > sum_end[63:32])
      || ((mark_next[63:32] == sum_end[63:32]) && (mark_next[31:0] >= sum_end[31:0]));
  assign mark_straddle = (mark_next[63:32] > write_seq_r[63:32])
      || ((mark_next[63:32] == write_seq_r[63:32]) && (mark_next[31:0] > write_seq_r[31:0]));

  always_comb begin
    if (write_held_r) begin
      write_value = write_end_r;
    end else if (write_marker_r && mark_below) begin
      write_value = mark_next;
    end else begin
      write_value = sum_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_valid_r && write_marker_r) begin
      mark_from_r <= mark_below ? sum_end : (mark_straddle ? mark_next : write_seq_r);
      mark_end_r  <= sum_end;
    end
  end

  assign o_mark_from = mark_from_r;
  assign o_mark_end  = mark_end_r;

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SEQ_W),
      .LANES(1)
  ) u_next_seq (
      .i_clk     (i_clk),
      .i_wr_en   (write_valid_r),
      .i_wr_addr (write_channel_r),
      .i_wr_data (write_value),
      .i_wr_lanes(1'b1),
      .i_rd_en   (push || marker_read),
      .i_rd_addr (marker_read ? i_sel_channel : input_head.header.channel),
      .o_rd_data (table_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      forward_valid_r <= 1'b0;
    end else begin
      forward_valid_r <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_valid_r) begin
      forward_channel_r <= write_channel_r;
      forward_value_r   <= write_value;
    end
  end

  // next sequence seen by each waiting row. a row pushed last cycle takes it from the table
  always_comb begin
    for (int s = 0; s < RELROW_SLOTS; s++) begin
      if (loaded_r[s]) begin
        base_next[s] = next_r[s];
      end else if (forward_valid_r && (forward_channel_r == slot_r[s].header.channel)) begin
        base_next[s] = forward_value_r;
      end else begin
        base_next[s] = table_data;
      end
    end
  end

  // the oldest first row whose packet is not selected yet
  always_comb begin
    for (int s = 0; s < RELROW_SLOTS; s++) begin
      candidate[s] = valid_r[s] && slot_r[s].first && !selected_r[s];
    end
    cand_slot = '0;
    for (int s = RELROW_SLOTS - 1; s >= 0; s--) begin
      if (candidate[s]) begin
        cand_slot = SLOT_W'(s);
      end
    end
  end

  assign cand_blocked = (i_sel_valid && !i_sel_held && (i_sel_channel == o_cand_header.channel))
      || (write_valid_r && !write_held_r && (write_channel_r == o_cand_header.channel));
  assign o_cand_valid = (candidate != '0) && !cand_blocked;
  assign o_cand_cell = slot_r[cand_slot].first_cell;
  assign o_cand_header = slot_r[cand_slot].header;

  always_comb begin
    if (i_sel_valid && i_sel_held && (i_sel_channel == o_cand_header.channel)) begin
      cand_next = i_sel_end;
    end else if (write_valid_r && write_held_r && (write_channel_r == o_cand_header.channel)) begin
      cand_next = write_end_r;
    end else begin
      cand_next = base_next[cand_slot];
    end
  end

  // messages below the next sequence are skipped, and a packet wholly below it emits nothing.
  // the 64-bit compares are split into halves that run side by side
  assign all_below = (cand_next[63:32] > slot_r[cand_slot].end_seq[63:32])
      || ((cand_next[63:32] == slot_r[cand_slot].end_seq[63:32])
      && (cand_next[31:0] >= slot_r[cand_slot].end_seq[31:0]));
  assign straddle = (cand_next[63:32] > o_cand_header.seq[63:32])
      || ((cand_next[63:32] == o_cand_header.seq[63:32]) && (cand_next[31:0] > o_cand_header.seq[31:0]));
  assign extra = cand_next[COUNT_W:0] - o_cand_header.seq[COUNT_W:0];

  // snapshot packets are never trimmed
  always_comb begin
    o_cand_seq       = o_cand_header.seq;
    o_cand_head_skip = o_cand_header.head_skip;
    o_cand_count     = SEQ_W'(o_cand_header.count);
    o_cand_end       = slot_r[cand_slot].end_seq;
    o_cand_drop      = '0;
    if (!o_cand_header.flags[FLAG_SNAPSHOT]) begin
      if (all_below) begin
        o_cand_count = '0;
        o_cand_end   = cand_next;
        o_cand_drop  = o_cand_header.count;
      end else if (straddle) begin
        o_cand_seq       = cand_next;
        o_cand_head_skip = o_cand_header.head_skip + COUNT_W'(extra);
        o_cand_count     = SEQ_W'(o_cand_header.count - COUNT_W'(extra));
        o_cand_drop      = COUNT_W'(extra);
      end
    end
  end

  // slot shift
  always_comb begin
    slot_nxt = slot_r;
    valid_nxt = valid_r;
    selected_nxt = selected_r;
    loaded_nxt = '1;
    for (int s = 0; s < RELROW_SLOTS; s++) begin
      next_nxt[s] = (write_valid_r && (write_channel_r == slot_r[s].header.channel)) ? write_value
          : base_next[s];
    end
    if (i_cand_select) begin
      selected_nxt[cand_slot] = 1'b1;
    end
    if (i_row_take) begin
      for (int s = 0; s < RELROW_SLOTS - 1; s++) begin
        slot_nxt[s] = slot_r[s+1];
        valid_nxt[s] = valid_r[s+1];
        selected_nxt[s] = selected_nxt[s+1];
        next_nxt[s] = next_nxt[s+1];
      end
      valid_nxt[RELROW_SLOTS-1] = 1'b0;
      selected_nxt[RELROW_SLOTS-1] = 1'b0;
    end
    if (push) begin
      for (int s = RELROW_SLOTS - 1; s >= 0; s--) begin
        if (!valid_nxt[s] && ((s == 0) || valid_nxt[s-1])) begin
          slot_nxt[s] = push_slot;
          valid_nxt[s] = 1'b1;
          selected_nxt[s] = 1'b0;
          loaded_nxt[s] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r      <= '0;
      selected_r   <= '0;
      loaded_r     <= '1;
      after_last_r <= 1'b1;
    end else begin
      valid_r    <= valid_nxt;
      selected_r <= selected_nxt;
      loaded_r   <= loaded_nxt;
      if (push) begin
        after_last_r <= input_head.last;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r <= slot_nxt;
    next_r <= next_nxt;
  end

  assign o_row_valid = valid_r[0];
  assign o_row_data  = slot_r[0].data;
  assign o_row_last  = slot_r[0].last;

`ifndef SYNTHESIS
  property p_input_room;
    @(posedge i_clk) disable iff (!i_rst_n)
    input_write |-> (input_count_r < INPUT_COUNT_W'(INPUT_DEPTH));
  endproperty
  a_input_room :
  assert property (p_input_room);

  property p_take_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_row_take |-> valid_r[0];
  endproperty
  a_take_valid :
  assert property (p_take_valid);

  // rows leave only for a packet that was selected
  property p_take_selected;
    @(posedge i_clk) disable iff (!i_rst_n) (i_row_take && slot_r[0].first) |-> selected_r[0];
  endproperty
  a_take_selected :
  assert property (p_take_selected);

  property p_select_candidate;
    @(posedge i_clk) disable iff (!i_rst_n) i_cand_select |-> o_cand_valid;
  endproperty
  a_select_candidate :
  assert property (p_select_candidate);

  property p_snapshot_untrimmed;
    @(posedge i_clk) disable iff (!i_rst_n) (i_cand_select && o_cand_header.flags[FLAG_SNAPSHOT])
        |-> ((o_cand_seq == o_cand_header.seq) && (o_cand_count == SEQ_W'(o_cand_header.count)));
  endproperty
  a_snapshot_untrimmed :
  assert property (p_snapshot_untrimmed);

  // a marker never moves the next sequence of its channel back
  property p_marker_next_kept;
    @(posedge i_clk) disable iff (!i_rst_n) (write_valid_r && write_marker_r)
        |-> (write_value >= mark_next);
  endproperty
  a_marker_next_kept :
  assert property (p_marker_next_kept);

  property p_trim_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_cand_select && straddle && !all_below && !o_cand_header.flags[FLAG_SNAPSHOT])
        |-> (extra < (COUNT_W + 1)'(o_cand_header.count));
  endproperty
  a_trim_in_range :
  assert property (p_trim_in_range);
`endif

endmodule
