module dfh_gap_queue #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 32,
    parameter  bit BYPASS  = 1'b0,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 4)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_pop_valid,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_busy
);

  localparam int OUT_DEPTH = 2;

  logic [ADDR_W-1:0] wr_ptr_r;
  logic [ADDR_W-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_nxt;
  logic read_issue;
  logic bypass;
  logic stored_push;
  logic read_pending_r;
  logic [WIDTH-1:0] ram_rd_data;
  logic out_push_ready;
  logic [1:0] out_count;
  logic [1:0] out_claimed;

  // With BYPASS set, a push into an idle queue goes straight to the output stage, which saves
  // the two cycles of the ram write and read.
  assign bypass = BYPASS && (stored_r == '0) && !read_pending_r && (out_count < 2'(OUT_DEPTH));
  assign stored_push = i_push && !bypass;

  dfh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_rst_n && stored_push),
      .i_wr_addr (wr_ptr_r),
      .i_wr_data (i_push_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (read_issue),
      .i_rd_addr (rd_ptr_r),
      .o_rd_data (ram_rd_data)
  );

  // a read is issued only when the output stage is sure to have room for it
  assign out_claimed = out_count + 2'(read_pending_r) - 2'(i_pop && o_pop_valid);
  assign read_issue  = i_rst_n && (stored_r != '0) && (out_claimed < 2'(OUT_DEPTH));

  always_comb begin
    stored_nxt = stored_r;
    if (stored_push) stored_nxt = stored_nxt + 1'b1;
    if (read_issue) stored_nxt = stored_nxt - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      stored_r       <= '0;
      read_pending_r <= 1'b0;
    end else begin
      stored_r       <= stored_nxt;
      read_pending_r <= read_issue;
      if (stored_push) begin
        wr_ptr_r <= (32'(wr_ptr_r) == DEPTH - 1) ? '0 : wr_ptr_r + 1'b1;
      end
      if (read_issue) begin
        rd_ptr_r <= (32'(rd_ptr_r) == DEPTH - 1) ? '0 : rd_ptr_r + 1'b1;
      end
    end
  end

  dfh_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(read_pending_r || (i_push && bypass)),
      .o_push_ready(out_push_ready),
      .i_push_data (read_pending_r ? ram_rd_data : i_push_data),
      .o_pop_valid (o_pop_valid),
      .i_pop_ready (i_pop),
      .o_pop_data  (o_pop_data),
      .o_count     (out_count)
  );

  assign o_count = stored_r + COUNT_W'(read_pending_r) + COUNT_W'(out_count);

  // a full output stage with rows behind it waits without any change
  assign o_busy  = read_issue || read_pending_r;

`ifndef SYNTHESIS
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) stored_push |-> (32'(stored_r) < DEPTH);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_read_lands;
    @(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> out_push_ready;
  endproperty
  a_read_lands :
  assert property (p_read_lands);

  property p_bypass_lands;
    @(posedge i_clk) disable iff (!i_rst_n) (i_push && bypass) |-> out_push_ready;
  endproperty
  a_bypass_lands :
  assert property (p_bypass_lands);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_push && !i_pop) |=> $stable(
        {wr_ptr_r, rd_ptr_r, stored_r, read_pending_r, out_count, o_pop_data}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_pop_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid);
`endif

endmodule
