module dfh_buf_alloc_wrap #(
    parameter  int BANKS      = 4,
    parameter  int BANK_CELLS = 2,
    localparam int CELL_ID_W  = $clog2(BANKS) + $clog2(BANK_CELLS),
    localparam int CELLS      = BANKS * BANK_CELLS
) (
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_cell_take,
    input logic                 i_spare_take,
    input logic                 i_free_valid,
    input logic [CELL_ID_W-1:0] i_free_cell,
    input logic [    BANKS-1:0] i_bank_sleep
);

  logic                 init_done;
  logic                 offer_valid;
  logic [CELL_ID_W-1:0] offer_cell;
  logic                 spare_valid;
  logic [CELL_ID_W-1:0] spare_cell;
  logic [    CELLS-1:0] held_r;

  // start in reset, which only an initial value can pin down in a proof
  logic                 first_r = 1'b1;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // cells the users hold
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (i_free_valid) held_r[i_free_cell] <= 1'b0;
      if (i_cell_take) held_r[offer_cell] <= 1'b1;
      if (i_spare_take) held_r[spare_cell] <= 1'b1;
    end
  end

  // cells are taken only when offered and come back only while held
  always_comb begin
    if (first_r) assume (!i_rst_n);
    if (i_rst_n) begin
      assume (!i_cell_take || offer_valid);
      assume (!i_spare_take || spare_valid);
      assume (!i_free_valid || (init_done && held_r[i_free_cell]));
    end
  end

  // no cell is handed out while a user holds it, and the offer and the spare differ
  always_comb begin
    if (i_rst_n && !first_r) begin
      assert (!offer_valid || !held_r[offer_cell]);
      assert (!spare_valid || !held_r[spare_cell]);
      assert (!(offer_valid && spare_valid) || (offer_cell != spare_cell));
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dfh_buf_alloc #(
      .BANKS     (BANKS),
      .BANK_CELLS(BANK_CELLS)
  ) u_alloc (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (init_done),
      .o_cell_valid   (offer_valid),
      .o_cell         (offer_cell),
      .i_cell_take    (i_cell_take),
      .o_spare_valid  (spare_valid),
      .o_spare_cell   (spare_cell),
      .i_spare_take   (i_spare_take),
      .i_free_valid   (i_free_valid),
      .i_free_cell    (i_free_cell),
      .i_bank_sleep   (i_bank_sleep),
      .o_bank_cells   (),
      .o_bank_wake_req(),
      .o_free_cells   (),
      .o_busy         ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
