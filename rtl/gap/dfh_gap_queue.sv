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
    output logic               o_busy,

    // head of the next cycle, after this cycle's push and pop
    output logic             o_next_valid,
    output logic [WIDTH-1:0] o_next_data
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
  logic in_valid;
  logic [WIDTH-1:0] in_data;
  logic head_valid_r;
  logic [WIDTH-1:0] head_r;
  logic second_valid_r;
  logic [WIDTH-1:0] second_r;
  logic out_pop;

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

  // output stage, a head and a second entry
  assign in_valid = read_pending_r || (i_push && bypass);
  assign in_data = read_pending_r ? ram_rd_data : i_push_data;
  assign out_pop = i_pop && head_valid_r;
  assign out_count = 2'(head_valid_r) + 2'(second_valid_r);
  assign out_push_ready = !second_valid_r || out_pop;

  always_comb begin
    o_next_valid = head_valid_r;
    o_next_data  = head_r;
    if (out_pop || !head_valid_r) begin
      o_next_valid = second_valid_r || in_valid;
      o_next_data  = second_valid_r ? second_r : in_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r   <= 1'b0;
      second_valid_r <= 1'b0;
    end else begin
      head_valid_r <= o_next_valid;
      if (out_pop || !head_valid_r) begin
        second_valid_r <= second_valid_r && in_valid;
      end else if (!second_valid_r) begin
        second_valid_r <= in_valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((out_pop || !head_valid_r) && o_next_valid) begin
      head_r <= o_next_data;
    end
    if (in_valid && (out_pop || !head_valid_r || !second_valid_r)) begin
      second_r <= in_data;
    end
  end

  assign o_pop_valid = head_valid_r;
  assign o_pop_data = head_r;

  assign o_count = stored_r + COUNT_W'(read_pending_r) + COUNT_W'(out_count);

  // a full output stage with rows behind it waits without any change
  assign o_busy = read_issue || read_pending_r;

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

  property p_out_room;
    @(posedge i_clk) disable iff (!i_rst_n) in_valid |-> out_push_ready;
  endproperty
  a_out_room :
  assert property (p_out_room);

  property p_next_head;
    @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |=> (o_pop_valid == $past(
        o_next_valid
    )) && (!o_pop_valid || (o_pop_data == $past(
        o_next_data
    )));
  endproperty
  a_next_head :
  assert property (p_next_head);

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_pop_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid);
`endif

endmodule
