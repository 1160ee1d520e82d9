module dfh_rcv_wheel_props
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS = 4,
    localparam int REC_W   = $clog2(RECORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [TICK_W-1:0] i_now_us,

    // a deadline armed by an open or split, or by an expiry that waits again
    input logic              i_arm,
    input logic [ REC_W-1:0] i_arm_record,
    input logic [TICK_W-1:0] i_arm_deadline,

    input logic             i_expire,
    input logic             i_expire_again,
    input logic [REC_W-1:0] i_expire_record,

    input logic             i_close,
    input logic [REC_W-1:0] i_close_record
);

  // the deadline each record waits for, as armed
  logic [RECORDS-1:0] waiting_r;
  logic [RECORDS-1:0][TICK_W-1:0] deadline_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      waiting_r <= '0;
    end else begin
      if (i_expire && !i_expire_again) waiting_r[i_expire_record] <= 1'b0;
      if (i_close) waiting_r[i_close_record] <= 1'b0;
      if (i_arm) waiting_r[i_arm_record] <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_arm) deadline_r[i_arm_record] <= i_arm_deadline;
  end

  // one expiry per armed deadline
  a_wheel_expire_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_expire || waiting_r[i_expire_record]);

  // never before the deadline
  a_wheel_not_early :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_expire || (tick_diff(
      i_now_us, deadline_r[i_expire_record]
  ) >= 0));

endmodule
