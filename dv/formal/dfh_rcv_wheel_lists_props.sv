module dfh_rcv_wheel_lists_props
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = 256,
    parameter  int SLOT_BITS = SLOT_W,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int LINK_W    = REC_W + 1,
    localparam int PLACE_W   = 2 + SLOT_BITS,
    localparam int SLOTS     = 1 << SLOT_BITS,
    localparam int REF_W     = (REC_W > PLACE_W) ? REC_W : PLACE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_op_valid,
    input logic [  REC_W-1:0] i_op_record,
    input logic               i_op_remove,
    input logic               i_op_insert,
    input logic [PLACE_W-1:0] i_op_target,

    // links as the lists hold them, a back link with its head flag above the target
    input logic [ LINK_W-1:0] i_next    [RECORDS],
    input logic [    REF_W:0] i_prev    [RECORDS],
    input logic [ LINK_W-1:0] i_due_head,
    input logic [RECORDS-1:0] i_armed,

    // slot heads of levels 1 to 3, each valid only with its filled flag
    input logic [REC_W-1:0] i_level1_heads [SLOTS],
    input logic [SLOTS-1:0] i_level1_filled,
    input logic [REC_W-1:0] i_level2_heads [SLOTS],
    input logic [SLOTS-1:0] i_level2_filled,
    input logic [REC_W-1:0] i_level3_heads [SLOTS],
    input logic [SLOTS-1:0] i_level3_filled
);

  localparam int LISTS = 3 * SLOTS + 1;
  localparam logic [LINK_W-1:0] LINK_NONE = {1'b1, REC_W'(0)};

  // an empty slot reads as no link
  logic [2:0][SLOTS-1:0][LINK_W-1:0] heads;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      heads[0][slot] = i_level1_filled[slot] ? {1'b0, i_level1_heads[slot]} : LINK_NONE;
      heads[1][slot] = i_level2_filled[slot] ? {1'b0, i_level2_heads[slot]} : LINK_NONE;
      heads[2][slot] = i_level3_filled[slot] ? {1'b0, i_level3_heads[slot]} : LINK_NONE;
    end
  end

  // the due list has one place, whatever slot it is given
  function automatic logic [PLACE_W-1:0] list_of(input logic [PLACE_W-1:0] place);
    return (place[PLACE_W-1-:2] == LIST_DUE) ? '0 : place;
  endfunction

  function automatic logic [LINK_W-1:0] head_of(input logic [PLACE_W-1:0] place);
    logic [1:0] level;
    logic [SLOT_BITS-1:0] slot;
    {level, slot} = place;
    return (level == LIST_DUE) ? i_due_head : heads[level-1'b1][slot];
  endfunction

  function automatic logic [REF_W:0] back_of(input logic head, input logic [REF_W-1:0] target);
    return {head, target};
  endfunction

  // list and place in it of every armed record, the head at place 0
  logic [RECORDS-1:0][PLACE_W-1:0] list_r;
  logic [RECORDS-1:0][REC_W-1:0] rank_r;
  logic [PLACE_W-1:0] op_list;
  logic [PLACE_W-1:0] op_target;
  logic [REC_W-1:0] op_rank;

  assign op_list   = list_r[i_op_record];
  assign op_rank   = rank_r[i_op_record];
  assign op_target = list_of(i_op_target);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_r <= '0;
      rank_r <= '0;
    end else if (i_op_valid) begin
      for (int record = 0; record < RECORDS; record++) begin
        if (i_armed[record] && (REC_W'(record) != i_op_record)) begin
          logic [REC_W-1:0] rank;
          rank = rank_r[record];
          if (i_op_remove && (list_r[record] == op_list) && (rank_r[record] > op_rank)) begin
            rank = rank - 1'b1;
          end
          if (i_op_insert && (list_r[record] == op_target)) rank = rank + 1'b1;
          rank_r[record] <= rank;
        end
      end
      if (i_op_insert) begin
        list_r[i_op_record] <= op_target;
        rank_r[i_op_record] <= '0;
      end
    end
  end

  // An armed record is linked from the head of its own list or from the record one place ahead,
  // and its next record links back to it. Ranks rise by one along a list, so no list closes on
  // itself, and every head names an armed record of its list. Records off the wheel are then on
  // no list, since no head and no armed record links to them.
  logic record_wrong;
  logic head_wrong;

  always_comb begin
    record_wrong = 1'b0;
    for (int record = 0; record < RECORDS; record++) begin
      if (i_armed[record]) begin
        logic [REC_W-1:0] ahead;
        logic [REC_W-1:0] behind;
        ahead  = i_prev[record][REC_W-1:0];
        behind = i_next[record][REC_W-1:0];
        if (list_r[record] != list_of(list_r[record])) record_wrong = 1'b1;
        if (i_prev[record][REF_W]) begin
          if ((list_of(
                  i_prev[record][PLACE_W-1:0]
              ) != list_r[record]) || (rank_r[record] != '0) || (head_of(
                  list_r[record]
              ) != {1'b0, REC_W'(record)})) begin
            record_wrong = 1'b1;
          end
        end else if (!i_armed[ahead] || (list_r[ahead] != list_r[record]) ||
                     (i_next[ahead] != {1'b0, REC_W'(record)}) ||
                     (32'(rank_r[record]) != 32'(rank_r[ahead]) + 1)) begin
          record_wrong = 1'b1;
        end
        if (!i_next[record][REC_W] && (!i_armed[behind] || (i_prev[behind] != back_of(
                1'b0, REF_W'(record)
            )))) begin
          record_wrong = 1'b1;
        end
      end
    end
  end

  always_comb begin
    head_wrong = 1'b0;
    for (int list = 0; list < LISTS; list++) begin
      logic [PLACE_W-1:0] place;
      logic [ LINK_W-1:0] head;
      place = (list == 0) ? '0 : {2'(1 + (list - 1) / SLOTS), SLOT_BITS'((list - 1) % SLOTS)};
      head  = head_of(place);
      if (!head[REC_W] && (!i_armed[head[REC_W-1:0]] || !i_prev[head[REC_W-1:0]][REF_W] ||
          (list_r[head[REC_W-1:0]] != place))) begin
        head_wrong = 1'b1;
      end
    end
  end

  a_wheel_list_links :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !record_wrong);

  a_wheel_list_heads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !head_wrong);

  // every operation removes a record on the wheel or inserts one, and inserts only one that is
  // off the wheel or removed in the same cycle
  logic op_wrong;

  assign op_wrong = i_op_valid && (!(i_op_remove || i_op_insert) ||
      (i_op_remove && !i_armed[i_op_record]) || (!i_op_remove && i_armed[i_op_record]));

  a_wheel_list_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !op_wrong);

endmodule
