module dfh_dma_irq
  import dfh_dma_pkg::*;
#(
    parameter int CYCLES_PER_US = 384
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_restart,
    input  logic                   i_ack,
    input  logic [           15:0] i_irq_count,
    input  logic [           23:0] i_irq_time_us,
    input  logic                   i_done_valid,
    input  logic [    ITEMS_W-1:0] i_done_records,
    input  logic [IRQ_COUNT_W-1:0] i_count_sum,
    output logic [IRQ_COUNT_W-1:0] o_count,
    output logic                   o_irq,
    output logic                   o_busy
);

  localparam int CYCLE_W = $clog2(CYCLES_PER_US);

  logic [IRQ_COUNT_W-1:0] count_r;
  logic running_r;
  logic [CYCLE_W-1:0] cycle_r;
  logic [23:0] elapsed_us_r;
  logic irq_r;
  logic arrived;
  logic count_reached;
  logic time_reached;
  logic timed;
  logic counting;

  assign arrived = i_done_valid && (i_done_records != '0);
  assign count_reached = (i_irq_count != '0) && (count_r >= IRQ_COUNT_W'(i_irq_count));
  assign time_reached = (i_irq_time_us != '0) && running_r && (elapsed_us_r >= i_irq_time_us);

  // The timer holds while the interrupt is pending, while IRQ_TIME is zero, or once it has
  // saturated, because none of them can change what it raises. Only a running timer keeps the
  // clock on.
  assign timed = running_r && !irq_r && (i_irq_time_us != '0);
  assign counting = timed && (elapsed_us_r != '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_restart) begin
      count_r      <= '0;
      running_r    <= 1'b0;
      cycle_r      <= '0;
      elapsed_us_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      // the sum of a completion is built once for all rings
      if (i_done_valid) begin
        count_r <= i_count_sum;
      end else if (i_ack) begin
        count_r <= '0;
      end

      // the timer starts with the first record after an acknowledgement
      if (running_r && !i_ack) begin
        if (counting && (32'(cycle_r) == CYCLES_PER_US - 1)) begin
          cycle_r      <= '0;
          elapsed_us_r <= elapsed_us_r + 1'b1;
        end else if (counting) begin
          cycle_r <= cycle_r + 1'b1;
        end
      end else begin
        cycle_r      <= '0;
        elapsed_us_r <= '0;
        running_r    <= arrived;
      end

      if (i_ack) begin
        irq_r <= 1'b0;
      end else if (count_reached || time_reached) begin
        irq_r <= 1'b1;
      end
    end
  end

  assign o_irq   = irq_r;
  assign o_count = count_r;

  // a saturated timer that is still timed has reached IRQ_TIME, so its interrupt rises next
  assign o_busy  = timed || (!irq_r && count_reached);

`ifndef SYNTHESIS
  property p_timer_idle;
    @(posedge i_clk) disable iff (!i_rst_n) !running_r |-> (elapsed_us_r == '0);
  endproperty
  a_timer_idle :
  assert property (p_timer_idle);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_restart && !i_ack && !i_done_valid) |=>
        $stable(
        {count_r, running_r, cycle_r, elapsed_us_r, irq_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
