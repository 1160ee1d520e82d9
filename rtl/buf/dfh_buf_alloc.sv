module dfh_buf_alloc
  import dfh_pkg::*;
  import dfh_buf_pkg::*;
#(
    parameter  int BANKS        = NUM_BANKS,
    parameter  int BANK_CELLS   = CELLS_PER_BANK,
    localparam int BANK_SEL_W   = $clog2(BANKS),
    localparam int SLOT_W       = $clog2(BANK_CELLS),
    localparam int CELL_ID_W    = BANK_SEL_W + SLOT_W,
    localparam int BANK_FILL_W  = SLOT_W + 1,
    localparam int TOTAL_FILL_W = CELL_ID_W + 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // first-cell offer
    output logic                 o_cell_valid,
    output logic [CELL_ID_W-1:0] o_cell,
    input  logic                 i_cell_take,

    // next cell for the enqueue side
    output logic                 o_spare_valid,
    output logic [CELL_ID_W-1:0] o_spare_cell,
    input  logic                 i_spare_take,

    // cells coming back from the dequeue side
    input logic                 i_free_valid,
    input logic [CELL_ID_W-1:0] i_free_cell,

    input  logic [       BANKS-1:0]                  i_bank_sleep,
    output logic [       BANKS-1:0][BANK_FILL_W-1:0] o_bank_cells,
    output logic [       BANKS-1:0]                  o_bank_wake_req,
    output logic [TOTAL_FILL_W-1:0]                  o_free_cells,
    output logic                                     o_busy
);

  logic init_done_r;
  logic [BANK_FILL_W-1:0] init_cell_r;
  logic offer_valid_r;
  logic [CELL_ID_W-1:0] offer_cell_r;
  logic spare_valid_r;
  logic [CELL_ID_W-1:0] spare_cell_r;
  logic [BANK_SEL_W-1:0] offer_ptr_r;
  logic [BANK_SEL_W-1:0] spare_ptr_r;
  logic [BANKS-1:0][BANK_FILL_W-1:0] bank_cells_r;
  logic [BANKS-1:0] wake_req_r;

  logic [BANKS-1:0] list_push;
  logic [BANKS-1:0][SLOT_W-1:0] list_push_cell;
  logic [BANKS-1:0] list_push_ready;
  logic [BANKS-1:0] list_head_valid;
  logic [BANKS-1:0][SLOT_W-1:0] list_head_cell;
  logic [BANKS-1:0] list_pop;
  logic [BANKS-1:0][BANK_FILL_W-1:0] list_count;
  logic [BANKS-1:0] list_busy;

  // round-robin pick of the first set bit at or after the pointer
  function automatic logic [BANK_SEL_W:0] pick(input logic [BANKS-1:0] mask,
                                               input logic [BANK_SEL_W-1:0] ptr);
    logic [  BANK_SEL_W:0] result;
    logic [BANK_SEL_W-1:0] bank;
    result = '0;
    for (int step = BANKS - 1; step >= 0; step--) begin
      bank = ptr + BANK_SEL_W'(step);
      if (mask[bank]) begin
        result = {1'b1, bank};
      end
    end
    return result;
  endfunction

  // free lists
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_list
    assign list_push[bank] = init_done_r
        ? (i_free_valid && (i_free_cell[CELL_ID_W-1-:BANK_SEL_W] == BANK_SEL_W'(bank)))
        : (init_cell_r != BANK_FILL_W'(BANK_CELLS));
    assign list_push_cell[bank] = init_done_r ? i_free_cell[SLOT_W-1:0] : init_cell_r[SLOT_W-1:0];

    dfh_buf_fifo #(
        .WIDTH(SLOT_W),
        .DEPTH(BANK_CELLS)
    ) u_list (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(list_push[bank]),
        .o_push_ready(list_push_ready[bank]),
        .i_push_data (list_push_cell[bank]),
        .o_pop_valid (list_head_valid[bank]),
        .i_pop_ready (list_pop[bank]),
        .o_pop_data  (list_head_cell[bank]),
        .o_count     (list_count[bank]),
        .o_busy      (list_busy[bank])
    );
  end

  // bank choice, on the sleep state of the last cycle
  logic [BANKS-1:0] sleep_r;
  logic [BANKS-1:0] candidate;
  logic [BANKS-1:0] in_use;
  logic [BANKS-1:0] spread;
  logic [BANKS-1:0] preferred;
  logic spare_need;
  logic offer_need;
  logic [BANK_SEL_W:0] spare_pick;
  logic [BANK_SEL_W:0] offer_pick;
  logic spare_claim;
  logic spare_fill;
  logic offer_ready;
  logic offer_fill;
  logic [BANKS-1:0] spare_pop;
  logic [BANKS-1:0] offer_pop;

  always_comb begin
    int taken;
    for (int bank = 0; bank < BANKS; bank++) begin
      candidate[bank] = init_done_r && !sleep_r[bank] && list_head_valid[bank];
      in_use[bank] = (bank_cells_r[bank] != '0);
    end

    // the lowest candidates join the in-use banks so that headers and rows spread
    spread = '0;
    taken  = 0;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (candidate[bank] && (taken < SPREAD_BANKS)) begin
        spread[bank] = 1'b1;
        taken++;
      end
    end
    preferred = candidate & (in_use | spread);
  end

  // The picks use only registered state, so a take or a sleep input reaches the free lists
  // through the final enables alone. A bank that fell asleep in this cycle is skipped by its
  // enable and the refill comes one cycle later.
  assign spare_need = !spare_valid_r;
  assign offer_need = !offer_valid_r || i_cell_take;
  assign spare_pick = pick(preferred, spare_ptr_r);
  assign spare_claim = spare_need && spare_pick[BANK_SEL_W];
  assign offer_pick = pick(
      preferred & ~(spare_claim ? BANKS'(1) << spare_pick[BANK_SEL_W-1:0] : '0), offer_ptr_r
  );
  assign spare_fill = spare_claim && !i_bank_sleep[spare_pick[BANK_SEL_W-1:0]];
  assign offer_ready = offer_pick[BANK_SEL_W] && !i_bank_sleep[offer_pick[BANK_SEL_W-1:0]];
  assign offer_fill = offer_need && offer_ready;

  // pops per bank, the offer pop still without the take
  always_comb begin
    spare_pop = '0;
    offer_pop = '0;
    if (spare_fill) begin
      spare_pop[spare_pick[BANK_SEL_W-1:0]] = 1'b1;
    end
    if (offer_ready) begin
      offer_pop[offer_pick[BANK_SEL_W-1:0]] = 1'b1;
    end
  end

  assign list_pop = spare_pop | (offer_need ? offer_pop : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r   <= 1'b0;
      init_cell_r   <= '0;
      offer_valid_r <= 1'b0;
      offer_cell_r  <= '0;
      spare_valid_r <= 1'b0;
      spare_cell_r  <= '0;
      offer_ptr_r   <= '0;
      spare_ptr_r   <= '0;
      sleep_r       <= '0;
    end else begin
      sleep_r <= i_bank_sleep;

      if (!init_done_r) begin
        init_cell_r <= init_cell_r + 1'b1;
        init_done_r <= (init_cell_r == BANK_FILL_W'(BANK_CELLS));
      end

      // a spare take is never followed by another within four cycles, so the refill waits
      if (i_spare_take) begin
        spare_valid_r <= 1'b0;
      end else if (spare_fill) begin
        spare_valid_r <= 1'b1;
      end
      if (spare_fill) begin
        spare_cell_r <= {spare_pick[BANK_SEL_W-1:0], list_head_cell[spare_pick[BANK_SEL_W-1:0]]};
        spare_ptr_r  <= spare_pick[BANK_SEL_W-1:0] + 1'b1;
      end

      if (offer_need) begin
        offer_valid_r <= offer_ready;
      end
      if (offer_fill) begin
        offer_cell_r <= {offer_pick[BANK_SEL_W-1:0], list_head_cell[offer_pick[BANK_SEL_W-1:0]]};
        offer_ptr_r  <= offer_pick[BANK_SEL_W-1:0] + 1'b1;
      end
    end
  end

  // occupancy counts every cell outside the free list, including the offer and the spare
  logic [TOTAL_FILL_W-1:0] awake_free;
  logic [TOTAL_FILL_W-1:0] all_free;
  logic [BANK_SEL_W:0] awake_banks;
  logic [BANK_SEL_W:0] sleeper;
  logic short;
  logic wake_set;
  logic recheck_r;

  always_comb begin
    awake_free  = '0;
    all_free    = '0;
    awake_banks = '0;
    sleeper     = '0;
    for (int bank = 0; bank < BANKS; bank++) begin
      all_free = all_free + TOTAL_FILL_W'(list_count[bank]);
      if (!sleep_r[bank]) begin
        awake_free  = awake_free + TOTAL_FILL_W'(list_count[bank]);
        awake_banks = awake_banks + (BANK_SEL_W + 1)'(list_count[bank] != '0);
      end
    end
    for (int bank = BANKS - 1; bank >= 0; bank--) begin
      if (sleep_r[bank]) begin
        sleeper = {1'b1, BANK_SEL_W'(bank)};
      end
    end
  end

  // a second awake bank keeps header and row writes apart
  assign short = (awake_free < TOTAL_FILL_W'(WAKE_FREE_CELLS))
      || (awake_banks < (BANK_SEL_W + 1)'(MIN_AWAKE_BANKS));
  assign wake_set = init_done_r && sleeper[BANK_SEL_W] && short;

  // The wake check works on registered counts and sleep state, so the cycle after any change
  // to them is clocked to let the check see it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recheck_r <= 1'b1;
    end else begin
      recheck_r <= !init_done_r || (list_push != '0) || spare_fill || offer_fill
          || (sleep_r != i_bank_sleep);
    end
  end

  // The pop arrives late, so it only selects between the two outcomes. The count plus one is
  // formed from the free list count, which adds up with bank_cells_r to BANK_CELLS, because
  // synthesis folds a select between two sums of one register back into a carry chain that
  // starts at the select.
  logic [BANKS-1:0][BANK_FILL_W-1:0] bank_cells_kept;
  logic [BANKS-1:0][BANK_FILL_W-1:0] bank_cells_popped;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_cells
    assign bank_cells_kept[bank] = list_push[bank] ? bank_cells_r[bank] - 1'b1 : bank_cells_r[bank];
    assign bank_cells_popped[bank] = list_push[bank]
        ? bank_cells_r[bank] : BANK_FILL_W'(BANK_CELLS + 1) - list_count[bank];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wake_req_r <= '0;
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_cells_r[bank] <= BANK_FILL_W'(BANK_CELLS);
      end
    end else begin
      wake_req_r <= '0;
      if (wake_set) begin
        wake_req_r[sleeper[BANK_SEL_W-1:0]] <= 1'b1;
      end

      for (int bank = 0; bank < BANKS; bank++) begin
        bank_cells_r[bank] <= list_pop[bank] ? bank_cells_popped[bank] : bank_cells_kept[bank];
      end
    end
  end

  assign o_init_done = init_done_r;
  assign o_cell_valid = offer_valid_r;
  assign o_cell = offer_cell_r;
  assign o_spare_valid = spare_valid_r;
  assign o_spare_cell = spare_cell_r;
  assign o_bank_cells = bank_cells_r;
  assign o_bank_wake_req = wake_req_r;
  assign o_free_cells = all_free;

  // Busy is built from flops and a few gates because it drives the clock enable. An empty
  // offer or spare counts while any list has a head, even if its bank sleeps, because a wake
  // follows. A change of bank sleep while the unit is stopped is not busy, because the power
  // manager cannot announce it a cycle ahead. The stale sleep state is safe: a bank that fell
  // asleep is skipped by the final enables, one that woke is only picked a cycle later, and the
  // first clocked cycle starts the wake check again.
  assign o_busy = !init_done_r || recheck_r || (wake_req_r != '0) || (list_busy != '0)
      || ((!spare_valid_r || !offer_valid_r) && (list_head_valid != '0));

`ifndef SYNTHESIS
  property p_list_room;
    @(posedge i_clk) disable iff (!i_rst_n) &(list_push_ready | ~list_push);
  endproperty
  a_list_room :
  assert property (p_list_room);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_cell_take && !i_spare_take
        && !i_free_valid) |=> $stable(
        {init_done_r, init_cell_r, offer_valid_r, offer_cell_r, spare_valid_r, spare_cell_r}
    ) && $stable(
        {offer_ptr_r, spare_ptr_r, bank_cells_r, wake_req_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_take_offered;
    @(posedge i_clk) disable iff (!i_rst_n) i_cell_take |-> offer_valid_r;
  endproperty
  a_take_offered :
  assert property (p_take_offered);

  property p_spare_offered;
    @(posedge i_clk) disable iff (!i_rst_n) i_spare_take |-> spare_valid_r;
  endproperty
  a_spare_offered :
  assert property (p_spare_offered);

  // the offer and the spare never hold the same cell
  property p_staged_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
        (offer_valid_r && spare_valid_r) |-> (offer_cell_r != spare_cell_r);
  endproperty
  a_staged_apart :
  assert property (p_staged_apart);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_count_check
    property p_count_adds_up;
      @(posedge i_clk) disable iff (!i_rst_n)
          (32'(list_count[bank]) + 32'(bank_cells_r[bank])) == BANK_CELLS;
    endproperty
    a_count_adds_up :
    assert property (p_count_adds_up);
  end
`endif

endmodule
