module dfh_seq_compare
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input  logic                 i_narrow,
    input  logic                 i_known,
    input  logic     [SEQ_W-1:0] i_first,
    input  logic     [SEQ_W-1:0] i_end,
    input  logic     [SEQ_W-1:0] i_frontier,
    output seq_cmp_t             o_cmp
);

  localparam logic [HALF_W-1:0] TIE = {1'b1, {(HALF_W - 1) {1'b0}}};

  logic               relative;
  logic [ HALF_W-1:0] diff;
  logic [ HALF_W-1:0] end_diff;
  logic [COUNT_W-1:0] back;
  logic [  SEQ_W-1:0] full_diff;
  logic               tie;
  logic               ahead_low;
  logic               behind_low;

  // a 4-byte sequence is judged by its low-word distance to the frontier, which is
  // the same for every high word, so the high word is settled later with a carry
  assign relative = i_narrow || !i_known;

  assign diff = i_first[HALF_W-1:0] - i_frontier[HALF_W-1:0];
  assign end_diff = i_end[HALF_W-1:0] - i_frontier[HALF_W-1:0];
  assign back = i_frontier[COUNT_W-1:0] - i_first[COUNT_W-1:0];
  assign full_diff = i_first - i_frontier;

  assign tie = (diff == TIE);
  assign ahead_low = (diff != '0) && (!diff[HALF_W-1] || tie);
  assign behind_low = diff[HALF_W-1] && !tie;

  always_comb begin
    o_cmp.wrap_up = (i_first[HALF_W-1:0] < i_frontier[HALF_W-1:0]);
    o_cmp.wrap_down = (i_first[HALF_W-1:0] > i_frontier[HALF_W-1:0]);
    o_cmp.head_skip = back;
    o_cmp.tail_count = end_diff[COUNT_W-1:0];

    if (relative) begin
      o_cmp.forward = ahead_low;
      o_cmp.clamp = behind_low && o_cmp.wrap_down;
      o_cmp.duplicate = end_diff[HALF_W-1] || (end_diff == '0);
      o_cmp.lost = SEQ_W'(diff);
    end else begin
      o_cmp.forward = (i_first > i_frontier);
      o_cmp.clamp = 1'b0;
      o_cmp.duplicate = (i_end <= i_frontier);
      o_cmp.lost = full_diff;
    end
  end

endmodule
