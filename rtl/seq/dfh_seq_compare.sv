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
  logic              tie;
  logic              ahead_low;
  logic              behind_low;
  logic [  HALF_W:0] gap_sum;
  logic [HALF_W-1:0] gap_carry;
  logic [HALF_W+1:0] gap_total;
  logic              low_wide;
  logic              high_wide;
  logic [HALF_W-1:0] first_hi;
  logic [HALF_W-1:0] end_hi;
  logic [HALF_W-1:0] bound_hi;

  assign diff = i_first[HALF_W-1:0] - i_bound[HALF_W-1:0];
  assign end_diff = i_end[HALF_W-1:0] - i_bound[HALF_W-1:0];
  assign first_hi = i_first[SEQ_W-1:HALF_W];
  assign end_hi = i_end[SEQ_W-1:HALF_W];
  assign bound_hi = i_bound[SEQ_W-1:HALF_W];

  // The low-word distance is compared with the maximum gap without first taking
  // the difference, so only one carry chain is in the way: first + ~bound + ~max_gap
  // + 1 reaches 2^32, or 2^33 when the low word did not wrap.
  always_comb begin
    gap_sum = {1'b0, i_first[HALF_W-1:0] ^ ~i_bound[HALF_W-1:0] ^ ~i_max_gap};
    gap_carry = (i_first[HALF_W-1:0] & ~i_bound[HALF_W-1:0]) |
        (i_first[HALF_W-1:0] & ~i_max_gap) | (~i_bound[HALF_W-1:0] & ~i_max_gap);
    gap_total = {1'b0, gap_sum} + {1'b0, gap_carry, 1'b1};
    if (i_first[HALF_W-1:0] >= i_bound[HALF_W-1:0]) begin
      low_wide = gap_total[HALF_W+1];
    end else begin
      low_wide = gap_total[HALF_W+1:HALF_W] != '0;
    end

    // the high word of the distance is not zero
    if (i_first[HALF_W-1:0] < i_bound[HALF_W-1:0]) begin
      high_wide = !next_word(first_hi, bound_hi);
    end else begin
      high_wide = first_hi != bound_hi;
    end
  end

  assign tie = (diff == TIE);
  assign ahead_low = (diff != '0) && (!diff[HALF_W-1] || tie);
  assign behind_low = diff[HALF_W-1] && !tie;

  always_comb begin
    o_cmp.bound_hi_zero = (i_bound[SEQ_W-1:HALF_W] == '0);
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
      o_cmp.wide = low_wide;
    end else begin
      // 64-bit compares are taken word by word
      o_cmp.forward = (first_hi > bound_hi) || ((first_hi == bound_hi) && o_cmp.wrap_down);
      o_cmp.clamp = 1'b0;
      o_cmp.at = (i_first == i_bound);
      o_cmp.duplicate = (end_hi < bound_hi) || ((end_hi == bound_hi) && !o_cmp.end_lo_above);
      o_cmp.end_below = (end_hi < bound_hi) || ((end_hi == bound_hi) && o_cmp.end_lo_below);
      o_cmp.wide = high_wide || low_wide;
    end
  end

endmodule
