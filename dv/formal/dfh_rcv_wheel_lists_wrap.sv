module dfh_rcv_wheel_lists_wrap
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = 4,
    parameter  int SLOT_BITS = 1,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int LINK_W    = REC_W + 1,
    localparam int PLACE_W   = 2 + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic               i_op_valid,
    input logic [  REC_W-1:0] i_op_record,
    input logic               i_op_remove,
    input logic               i_op_insert,
    input logic [PLACE_W-1:0] i_op_target,
    input logic [PLACE_W-1:0] i_read_place
);

  logic first_r = 1'b1;
  logic [RECORDS-1:0] armed;

  always_ff @(posedge i_clk) first_r <= 1'b0;

  // operations as the walker and the update stages make them
  always_comb begin
    if (first_r) assume (!i_rst_n);
    assume (!i_op_valid || ((i_op_remove || i_op_insert) && (!i_op_remove || armed[i_op_record]) &&
        (i_op_remove || !armed[i_op_record])));
  end

  /* verilator lint_off PINCONNECTEMPTY */
  dfh_rcv_wheel_lists #(
      .RECORDS  (RECORDS),
      .SLOT_BITS(SLOT_BITS)
  ) u_lists (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_op_valid  (i_op_valid),
      .i_op_record (i_op_record),
      .i_op_remove (i_op_remove),
      .i_op_insert (i_op_insert),
      .i_op_target (i_op_target),
      .i_read_place(i_read_place),
      .o_read_head (),
      .o_due_head  (),
      .o_armed     (armed)
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
