module dfh_buf_cells_wrap
  import dfh_pkg::*;
  import dfh_buf_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_cell_take,
    input logic                 i_spare_take,
    input logic                 i_free_valid,
    input logic [   CELL_W-1:0] i_free_cell,
    input logic [NUM_BANKS-1:0] i_bank_sleep
);

  logic o_init_done;
  logic o_cell_valid;
  logic [CELL_W-1:0] o_cell;
  logic o_spare_valid;
  logic [CELL_W-1:0] o_spare_cell;
  logic [NUM_BANKS-1:0][BANK_COUNT_W-1:0] bank_cells;
  logic [BANK_W-1:0] free_bank;
  logic [BANK_COUNT_W-1:0] free_staged;

  // start in reset, which only an initial value can pin down in a proof
  logic first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // cells of the freed bank that sit in the offer or the spare
  assign free_bank = i_free_cell[CELL_W-1-:BANK_W];
  assign free_staged = BANK_COUNT_W'(o_cell_valid && (o_cell[CELL_W-1-:BANK_W] == free_bank))
      + BANK_COUNT_W'(o_spare_valid && (o_spare_cell[CELL_W-1-:BANK_W] == free_bank));

  // cells are taken only when offered and come back only to a bank that has some outside
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_cell_take || o_cell_valid);
      assume (!i_spare_take || o_spare_valid);
      assume (!i_free_valid || (o_init_done && (bank_cells[free_bank] > free_staged)));
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dfh_buf_alloc u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (o_init_done),
      .o_cell_valid   (o_cell_valid),
      .o_cell         (o_cell),
      .i_cell_take    (i_cell_take),
      .o_spare_valid  (o_spare_valid),
      .o_spare_cell   (o_spare_cell),
      .i_spare_take   (i_spare_take),
      .i_free_valid   (i_free_valid),
      .i_free_cell    (i_free_cell),
      .i_bank_sleep   (i_bank_sleep),
      .o_bank_cells   (bank_cells),
      .o_bank_wake_req(),
      .o_free_cells   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
