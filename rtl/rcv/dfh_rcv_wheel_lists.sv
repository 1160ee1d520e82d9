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
  localparam int REF_W = (REC_W > PLACE_W) ? REC_W : PLACE_W;

  // a link has its msb set for none
  typedef logic [LINK_W-1:0] link_t;
  localparam link_t LINK_NONE = {1'b1, REC_W'(0)};

  // the back link of a list head names its list, so a remove needs no place of its own
  typedef struct packed {
    logic             head;
    logic [REF_W-1:0] target;
  } back_t;

  link_t [RECORDS-1:0] next_r;
  back_t [RECORDS-1:0] prev_r;
  link_t [2:0][SLOTS-1:0] head_r;
  link_t due_head_r;
  logic [RECORDS-1:0] armed_r;

  function automatic link_t head_at(input logic [PLACE_W-1:0] place, input link_t due_head,
                                    input link_t [2:0][SLOTS-1:0] heads);
    logic [1:0] level;
    logic [SLOT_BITS-1:0] slot;
    {level, slot} = place;
    return (level == LIST_DUE) ? due_head : heads[level-1'b1][slot];
  endfunction

  // operation
  link_t op_next;
  back_t op_prev;
  link_t insert_head;
  logic [PLACE_W-1:0] prev_place;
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

  assign op_next = next_r[i_op_record];
  assign op_prev = prev_r[i_op_record];
  assign prev_place = op_prev.target[PLACE_W-1:0];
  assign {prev_level, prev_slot} = prev_place;
  assign {target_level, target_slot} = i_op_target;

  always_comb begin
    insert_head = head_at(i_op_target, due_head_r, head_r);
    // the record was the head of its own target list
    if (i_op_remove && (insert_head == {1'b0, i_op_record})) begin
      insert_head = op_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_op_valid) begin
      if (i_op_remove) begin
        if (!op_prev.head) begin
          next_r[op_prev.target[REC_W-1:0]] <= op_next;
        end
        if (!op_next[REC_W]) begin
          prev_r[op_next[REC_W-1:0]] <= op_prev;
        end
      end
      if (i_op_insert) begin
        next_r[i_op_record] <= insert_head;
        prev_r[i_op_record] <= head_back;
        if (!insert_head[REC_W]) begin
          prev_r[insert_head[REC_W-1:0]] <= record_back;
        end
      end
    end
  end

  // heads, the insert written last
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r <= {3 * SLOTS{LINK_NONE}};
      due_head_r <= LINK_NONE;
    end else if (i_op_valid) begin
      if (i_op_remove && op_prev.head) begin
        if (prev_level == LIST_DUE) begin
          due_head_r <= op_next;
        end else begin
          head_r[prev_level-1'b1][prev_slot] <= op_next;
        end
      end
      if (i_op_insert) begin
        if (target_level == LIST_DUE) begin
          due_head_r <= {1'b0, i_op_record};
        end else begin
          head_r[target_level-1'b1][target_slot] <= {1'b0, i_op_record};
        end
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

  assign o_read_head = head_at(i_read_place, due_head_r, head_r);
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
