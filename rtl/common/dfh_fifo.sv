module dfh_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push_valid,
    output logic               o_push_ready,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_pop_valid,
    input  logic               i_pop_ready,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic [COUNT_W-1:0] o_count
);

  logic [WIDTH-1:0] entries[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  assign o_push_ready = (count_r != COUNT_W'(DEPTH));
  assign o_pop_valid = (count_r != '0);
  assign o_pop_data = entries[rd_ptr_r];
  assign o_count = count_r;

  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // pointers
  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    count_nxt  = count_r;
    if (push) begin
      wr_ptr_nxt = (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
    end
    if (pop) begin
      rd_ptr_nxt = (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
    end
    case ({
      push, pop
    })
      2'b10:   count_nxt = count_r + 1'b1;
      2'b01:   count_nxt = count_r - 1'b1;
      default: count_nxt = count_r;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      count_r  <= count_nxt;
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (push) begin
      entries[wr_ptr_r] <= i_push_data;
    end
  end

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) (count_r <= COUNT_W'(DEPTH));
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_pop_data_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_pop_valid && !i_pop_ready) |=> $stable(
        o_pop_data
    );
  endproperty
  a_pop_data_stable :
  assert property (p_pop_data_stable);

  property p_count_tracks;
    @(posedge i_clk) disable iff (!i_rst_n) (push && !pop) |=> (count_r == $past(
        count_r
    ) + 1'b1);
  endproperty
  a_count_tracks :
  assert property (p_count_tracks);
`endif

endmodule
