module dfh_seq_compare
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input  logic                 i_narrow,
    input  logic     [SEQ_W-1:0] i_first,
    input  logic     [SEQ_W-1:0] i_end,
    input  logic     [SEQ_W-1:0] i_bound,
    input  logic     [     31:0] i_max_gap,
    output seq_cmp_t             o_cmp
);

  localparam logic [HALF_W-1:0] TIE = {1'b1, {(HALF_W - 1) {1'b0}}};

  logic [HALF_W-1:0] diff;
  logic [HALF_W-1:0] end_diff;
  logic [ SEQ_W-1:0] full_diff;
  logic              tie;
  logic              ahead_low;
  logic              behind_low;

  assign diff = i_first[HALF_W-1:0] - i_bound[HALF_W-1:0];
  assign end_diff = i_end[HALF_W-1:0] - i_bound[HALF_W-1:0];
  assign full_diff = i_first - i_bound;

  assign tie = (diff == TIE);
  assign ahead_low = (diff != '0) && (!diff[HALF_W-1] || tie);
  assign behind_low = diff[HALF_W-1] && !tie;

  always_comb begin
    o_cmp.wrap_up = (i_first[HALF_W-1:0] < i_bound[HALF_W-1:0]);
    o_cmp.wrap_down = (i_first[HALF_W-1:0] > i_bound[HALF_W-1:0]);
    o_cmp.end_lo_above = (i_end[HALF_W-1:0] > i_bound[HALF_W-1:0]);
    o_cmp.end_lo_below = (i_end[HALF_W-1:0] < i_bound[HALF_W-1:0]);

    // a 4-byte sequence is judged by its low-word distance to the bound, which is
    // the same for every high word, so the high word is settled later with a carry
    if (i_narrow) begin
      o_cmp.forward = ahead_low;
      o_cmp.clamp = behind_low && o_cmp.wrap_down;
      o_cmp.at = (diff == '0);
      o_cmp.duplicate = !ahead_low && (end_diff[HALF_W-1] || (end_diff == '0));
      o_cmp.end_below = !ahead_low && end_diff[HALF_W-1];
      o_cmp.wide = (diff > i_max_gap);
    end else begin
      o_cmp.forward = (i_first > i_bound);
      o_cmp.clamp = 1'b0;
      o_cmp.at = (i_first == i_bound);
      o_cmp.duplicate = (i_end <= i_bound);
      o_cmp.end_below = (i_end < i_bound);
      o_cmp.wide = (full_diff > SEQ_W'(i_max_gap));
    end
  end

endmodule
