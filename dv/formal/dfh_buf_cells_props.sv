module dfh_buf_cells_props
  import dfh_pkg::*;
  import dfh_buf_pkg::*;
(
    input logic                                      i_clk,
    input logic                                      i_rst_n,
    input logic                                      i_init_done,
    input logic [BANK_COUNT_W-1:0]                   i_init_cell,
    input logic                                      i_cell_valid,
    input logic [      BANK_W-1:0]                   i_cell_bank,
    input logic                                      i_cell_take,
    input logic                                      i_spare_valid,
    input logic [      BANK_W-1:0]                   i_spare_bank,
    input logic                                      i_spare_take,
    input logic                                      i_free_valid,
    input logic [      BANK_W-1:0]                   i_free_bank,
    input logic [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_bank_cells,
    input logic [   NUM_BANKS-1:0][BANK_COUNT_W-1:0] i_list_count,
    input logic [FREE_COUNT_W-1:0]                   i_free_cells,
    input logic [   NUM_BANKS-1:0]                   i_list_pop,
    input logic                                      i_spare_fill,
    input logic                                      i_offer_fill
);

  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] held_r;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] staged;
  logic [FREE_COUNT_W-1:0] outside;
  // cells that the users hold, per bank
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        held_r[bank] <= held_r[bank]
            + BANK_COUNT_W'(i_cell_take && (i_cell_bank == BANK_W'(bank)))
            + BANK_COUNT_W'(i_spare_take && (i_spare_bank == BANK_W'(bank)))
            - BANK_COUNT_W'(i_free_valid && (i_free_bank == BANK_W'(bank)));
      end
    end
  end

  // cells waiting in the offer and the spare, and all cells outside the free lists
  always_comb begin
    outside = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      staged[bank] = BANK_COUNT_W'(i_cell_valid && (i_cell_bank == BANK_W'(bank)))
          + BANK_COUNT_W'(i_spare_valid && (i_spare_bank == BANK_W'(bank)));
      outside = outside + FREE_COUNT_W'(held_r[bank]);
    end
    outside = outside + FREE_COUNT_W'(i_cell_valid) + FREE_COUNT_W'(i_spare_valid);
  end

  a_cells_init_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_done ? (32'(i_init_cell) == CELLS_PER_BANK + 1)
                  : (32'(i_init_cell) <= CELLS_PER_BANK));

  a_cells_no_offer_in_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_init_done || (!i_cell_valid && !i_spare_valid));

  // two fills in one cycle must pop two banks, or one head would be handed out twice
  a_cells_pops_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      i_list_pop
  ) == 32'(i_spare_fill) + 32'(i_offer_fill));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_cells_bank_total :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        32'(i_list_count[bank]) + 32'(i_bank_cells[bank]) == CELLS_PER_BANK);

    a_cells_bank_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_init_done || (i_bank_cells[bank] == held_r[bank] + staged[bank]));

    a_cells_bank_init :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_init_done || ((i_list_count[bank] == i_init_cell) && (held_r[bank] == '0)));

    a_cells_pop_only_head :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_list_pop[bank] || (i_list_count[bank] != '0));
  end

`ifndef FORMAL
  // simulation only, because the solver stalls on the sum over the banks in the induction step
  a_cells_total :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_init_done || (32'(i_free_cells) + 32'(outside) == NUM_CELLS));
`endif

endmodule
