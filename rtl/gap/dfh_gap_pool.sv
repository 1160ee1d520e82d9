module dfh_gap_pool #(
    parameter  int SIZE    = 256,
    parameter  bit SECOND  = 1'b0,
    localparam int INDEX_W = $clog2(SIZE),
    localparam int COUNT_W = INDEX_W + 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_enable,
    output logic               o_offer_valid,
    output logic [INDEX_W-1:0] o_offer,
    output logic               o_fill,
    output logic [INDEX_W-1:0] o_fill_index,
    input  logic               i_take,
    output logic               o_second_valid,
    output logic [INDEX_W-1:0] o_second,
    input  logic               i_second_take,
    input  logic               i_free_a,
    input  logic [INDEX_W-1:0] i_free_a_index,
    input  logic               i_free_b,
    input  logic [INDEX_W-1:0] i_free_b_index,
    output logic [COUNT_W-1:0] o_free_count,
    output logic               o_busy
);

  logic [SIZE-1:0] free_r;
  logic [SIZE-1:0] free_nxt;
  logic offer_valid_r;
  logic [INDEX_W-1:0] offer_r;
  logic [COUNT_W-1:0] free_count_r;
  logic [COUNT_W-1:0] free_count_nxt;
  logic [COUNT_W-1:0] free_count_base;
  logic [COUNT_W-1:0] free_count_less_one;
  logic [COUNT_W-1:0] free_count_less_two;
  logic first_taken;
  logic second_taken;
  logic load;
  logic load_from_second;
  logic next_valid;
  logic [INDEX_W-1:0] next_index;
  logic second_valid_r;
  logic [INDEX_W-1:0] second_r;
  logic second_load;
  logic second_next_valid;
  logic [INDEX_W-1:0] second_next;

  dfh_gap_pick #(
      .WIDTH(SIZE)
  ) u_pick (
      .i_request(free_r),
      .i_start  ('0),
      .o_valid  (next_valid),
      .o_index  (next_index)
  );

  // the offered entry leaves the bitmap, so a freed entry is offered only after it is free
  assign load = i_enable && (!offer_valid_r || i_take);

  // The second offer is the highest free entry, so both offers refill in one cycle. When only
  // the first offer is taken, the second moves up and the second refills.
  if (SECOND) begin : g_second
    logic [SIZE-1:0] reversed;
    logic top_valid;
    logic [INDEX_W-1:0] top_index;

    always_comb begin
      for (int entry = 0; entry < SIZE; entry++) begin
        reversed[entry] = free_r[SIZE-1-entry];
      end
    end

    dfh_gap_pick #(
        .WIDTH(SIZE)
    ) u_top_pick (
        .i_request(reversed),
        .i_start  ('0),
        .o_valid  (top_valid),
        .o_index  (top_index)
    );

    assign load_from_second = second_valid_r && !i_second_take;
    assign second_load = i_enable && (!second_valid_r || i_take);
    assign second_next = INDEX_W'(SIZE - 1) - top_index;
    assign second_next_valid = top_valid &&
        !(load && !load_from_second && (second_next == next_index));
  end else begin : g_single
    assign second_next = '0;
    assign load_from_second = 1'b0;
    assign second_load = 1'b0;
    assign second_next_valid = 1'b0;
  end

  always_comb begin
    free_nxt = free_r;
    if (load && !load_from_second && next_valid) free_nxt[next_index] = 1'b0;
    if (second_load && second_next_valid) free_nxt[second_next] = 1'b0;
    if (i_free_a) free_nxt[i_free_a_index] = 1'b1;
    if (i_free_b) free_nxt[i_free_b_index] = 1'b1;
  end

  // The takes arrive late in the cycle, so they only pick one of three counts made beforehand.
  always_comb begin
    free_count_base = free_count_r;
    if (i_free_a) free_count_base = free_count_base + 1'b1;
    if (i_free_b) free_count_base = free_count_base + 1'b1;
  end

  assign free_count_less_one = free_count_base - 1'b1;
  assign free_count_less_two = free_count_base - COUNT_W'(2);
  assign first_taken = i_take && offer_valid_r;
  assign second_taken = i_second_take && second_valid_r;

  always_comb begin
    case ({
      first_taken, second_taken
    })
      2'b00:   free_count_nxt = free_count_base;
      2'b11:   free_count_nxt = free_count_less_two;
      default: free_count_nxt = free_count_less_one;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r         <= '1;
      offer_valid_r  <= 1'b0;
      offer_r        <= '0;
      second_valid_r <= 1'b0;
      second_r       <= '0;
      free_count_r   <= COUNT_W'(SIZE);
    end else begin
      free_r       <= free_nxt;
      free_count_r <= free_count_nxt;
      if (load) begin
        offer_valid_r <= load_from_second || next_valid;
      end
      if (load && load_from_second) begin
        offer_r <= second_r;
      end else if (load && next_valid) begin
        offer_r <= next_index;
      end
      if (second_load) begin
        second_valid_r <= second_next_valid;
      end
      if (second_load && second_next_valid) begin
        second_r <= second_next;
      end
    end
  end

  assign o_offer_valid = offer_valid_r;
  assign o_offer = offer_r;
  assign o_second_valid = second_valid_r;
  assign o_second = second_r;
  assign o_fill = load && !load_from_second && next_valid;
  assign o_fill_index = next_index;
  assign o_free_count = free_count_r;

  // an empty offer is refilled once the bitmap holds a free entry
  assign o_busy = i_enable && (!offer_valid_r || (SECOND && !second_valid_r)) &&
      (free_count_r != COUNT_W'(offer_valid_r));

`ifndef SYNTHESIS
  logic [COUNT_W:0] bitmap_count;
  always_comb begin
    bitmap_count = (COUNT_W + 1)'(offer_valid_r) + (COUNT_W + 1)'(second_valid_r);
    for (int entry = 0; entry < SIZE; entry++) begin
      bitmap_count = bitmap_count + (COUNT_W + 1)'(free_r[entry]);
    end
  end

  property p_count_matches;
    @(posedge i_clk) disable iff (!i_rst_n) bitmap_count == (COUNT_W + 1)'(free_count_r);
  endproperty
  a_count_matches :
  assert property (p_count_matches);

  property p_free_a_allocated;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_free_a |-> !free_r[i_free_a_index] && !(offer_valid_r && (offer_r == i_free_a_index));
  endproperty
  a_free_a_allocated :
  assert property (p_free_a_allocated);

  property p_free_b_allocated;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_free_b |-> !free_r[i_free_b_index] && !(offer_valid_r && (offer_r == i_free_b_index));
  endproperty
  a_free_b_allocated :
  assert property (p_free_b_allocated);

  property p_frees_differ;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_free_a && i_free_b) |-> (i_free_a_index != i_free_b_index);
  endproperty
  a_frees_differ :
  assert property (p_frees_differ);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_take && !i_free_a && !i_free_b) |=>
        $stable(
        {free_r, offer_valid_r, offer_r, second_valid_r, second_r, free_count_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_take_offered;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> offer_valid_r;
  endproperty
  a_take_offered :
  assert property (p_take_offered);

  property p_second_take_offered;
    @(posedge i_clk) disable iff (!i_rst_n) i_second_take |-> (i_take && second_valid_r);
  endproperty
  a_second_take_offered :
  assert property (p_second_take_offered);

  // the second offer stands only beside a first one, and never on the same entry
  property p_offers_differ;
    @(posedge i_clk) disable iff (!i_rst_n)
    second_valid_r |-> (offer_valid_r && (offer_r != second_r));
  endproperty
  a_offers_differ :
  assert property (p_offers_differ);
`endif

endmodule
