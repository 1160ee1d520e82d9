module dfh_rcv_wheel_lists
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = 256,
    parameter  int SLOT_BITS = SLOT_W,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int LINK_W    = REC_W + 1,
    localparam int PLACE_W   = 2 + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    // one list operation a cycle, a remove followed by an insert
    input logic               i_op_valid,
    input logic [  REC_W-1:0] i_op_record,
    input logic               i_op_remove,
    input logic               i_op_insert,
    input logic [PLACE_W-1:0] i_op_target,

    // heads for the walker
    input  logic [PLACE_W-1:0] i_read_place,
    output logic [ LINK_W-1:0] o_read_head,
    output logic [ LINK_W-1:0] o_due_head,

    output logic [RECORDS-1:0] o_armed
);

  localparam int SLOTS = 1 << SLOT_BITS;
  localparam int LEVELS = 3;
  localparam int REF_W = (REC_W > PLACE_W) ? REC_W : PLACE_W;

  // a link has its msb set for none
  typedef logic [LINK_W-1:0] link_t;
  localparam link_t LINK_NONE = {1'b1, REC_W'(0)};

  // the back link of a list head names its list, so a remove needs no place of its own
  typedef struct packed {
    logic             head;
    logic [REF_W-1:0] target;
  } back_t;

  // Links and slot heads are flop arrays written through one port per link that an operation
  // can change, so each entry decodes its own write address instead of taking a whole-array mux.
  link_t next_r[RECORDS];
  back_t prev_r[RECORDS];
  link_t due_head_r;
  logic [RECORDS-1:0] armed_r;

  // operation
  logic unlink;
  logic link;
  link_t op_next;
  back_t op_prev;
  link_t insert_head;
  link_t target_head;
  logic [1:0] prev_level;
  logic [SLOT_BITS-1:0] prev_slot;
  logic [1:0] target_level;
  logic [SLOT_BITS-1:0] target_slot;

  // back links that an insert writes, widened without a cast that is void at some sizes
  back_t head_back;
  back_t record_back;

  always_comb begin
    head_back = '0;
    head_back.head = 1'b1;
    head_back.target[PLACE_W-1:0] = i_op_target;
    record_back = '0;
    record_back.target[REC_W-1:0] = i_op_record;
  end

  assign unlink = i_op_valid && i_op_remove;
  assign link = i_op_valid && i_op_insert;
  assign op_next = next_r[i_op_record];
  assign op_prev = prev_r[i_op_record];
  assign {prev_level, prev_slot} = op_prev.target[PLACE_W-1:0];
  assign {target_level, target_slot} = i_op_target;

  // slot heads, one array per level with a flag for a list that is not empty
  link_t [LEVELS-1:0] level_target_head;
  link_t [LEVELS-1:0] level_read_head;
  logic [1:0] read_level;
  logic [SLOT_BITS-1:0] read_slot;

  assign {read_level, read_slot} = i_read_place;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    logic [REC_W-1:0] head_r[SLOTS];
    logic [SLOTS-1:0] filled_r;
    logic unlink_here;
    logic link_here;

    assign unlink_here = unlink && op_prev.head && (prev_level == 2'(level + 1));
    assign link_here   = link && (target_level == 2'(level + 1));

    // the insert is written last, as it wins on the same slot
    always_ff @(posedge i_clk) begin
      if (unlink_here) begin
        head_r[prev_slot] <= op_next[REC_W-1:0];
      end
      if (link_here) begin
        head_r[target_slot] <= i_op_record;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        filled_r <= '0;
      end else begin
        if (unlink_here) begin
          filled_r[prev_slot] <= !op_next[REC_W];
        end
        if (link_here) begin
          filled_r[target_slot] <= 1'b1;
        end
      end
    end

    assign level_target_head[level] = filled_r[target_slot] ?
        {1'b0, head_r[target_slot]} : LINK_NONE;
    assign level_read_head[level] = filled_r[read_slot] ? {1'b0, head_r[read_slot]} : LINK_NONE;
  end

  assign target_head = (target_level == LIST_DUE) ? due_head_r :
      level_target_head[target_level-1'b1];
  assign o_read_head = (read_level == LIST_DUE) ? due_head_r : level_read_head[read_level-1'b1];

  always_comb begin
    insert_head = target_head;
    // the record was the head of its own target list
    if (i_op_remove && (target_head == {1'b0, i_op_record})) begin
      insert_head = op_next;
    end
  end

  // links, the insert written last
  always_ff @(posedge i_clk) begin
    if (unlink && !op_prev.head) begin
      next_r[op_prev.target[REC_W-1:0]] <= op_next;
    end
    if (link) begin
      next_r[i_op_record] <= insert_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (unlink && !op_next[REC_W]) begin
      prev_r[op_next[REC_W-1:0]] <= op_prev;
    end
    if (link) begin
      prev_r[i_op_record] <= head_back;
    end
    if (link && !insert_head[REC_W]) begin
      prev_r[insert_head[REC_W-1:0]] <= record_back;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      due_head_r <= LINK_NONE;
    end else begin
      if (unlink && op_prev.head && (prev_level == LIST_DUE)) begin
        due_head_r <= op_next;
      end
      if (link && (target_level == LIST_DUE)) begin
        due_head_r <= {1'b0, i_op_record};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
    end else if (i_op_valid) begin
      armed_r[i_op_record] <= i_op_insert;
    end
  end

  assign o_due_head = due_head_r;
  assign o_armed = armed_r;

`ifndef SYNTHESIS
  property p_remove_armed;
    @(posedge i_clk) disable iff (!i_rst_n) (i_op_valid && i_op_remove) |-> armed_r[i_op_record];
  endproperty
  a_remove_armed :
  assert property (p_remove_armed);

  property p_insert_unlisted;
    @(posedge i_clk) disable iff (!i_rst_n)
        (i_op_valid && i_op_insert && !i_op_remove) |-> !armed_r[i_op_record];
  endproperty
  a_insert_unlisted :
  assert property (p_insert_unlisted);

  property p_due_head_first;
    @(posedge i_clk) disable iff (!i_rst_n)
        !due_head_r[REC_W] |-> prev_r[due_head_r[REC_W-1:0]].head &&
        armed_r[due_head_r[REC_W-1:0]];
  endproperty
  a_due_head_first :
  assert property (p_due_head_first);
`endif

endmodule
