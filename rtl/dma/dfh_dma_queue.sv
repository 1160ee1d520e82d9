module dfh_dma_queue #(
    parameter  int WIDTH   = 9,
    parameter  int DEPTH   = 512,
    localparam int ADDR_W  = $clog2(DEPTH),
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push_valid,
    output logic             o_push_ready,
    input  logic [WIDTH-1:0] i_push_data,
    output logic             o_pop_valid,
    input  logic             i_pop_ready,
    output logic [WIDTH-1:0] o_pop_data,
    output logic             o_busy
);

  logic [ADDR_W-1:0] write_ptr_r;
  logic [ADDR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] stored_r;
  logic [COUNT_W-1:0] stored_nxt;
  logic head_valid_r;
  logic head_valid_nxt;
  logic push;
  logic pop;
  logic fetch;

  assign push = i_push_valid && o_push_ready;
  assign pop = head_valid_r && i_pop_ready;

  // the RAM output register is the head of the queue
  assign fetch = (stored_r != '0) && (!head_valid_r || pop);

  assign o_push_ready = (32'(stored_r) + 32'(head_valid_r)) < DEPTH;
  assign o_pop_valid = head_valid_r;
  assign o_busy = (stored_r != '0) || head_valid_r;

  always_comb begin
    stored_nxt = stored_r;
    if (push && !fetch) begin
      stored_nxt = stored_r + 1'b1;
    end else if (!push && fetch) begin
      stored_nxt = stored_r - 1'b1;
    end
    head_valid_nxt = fetch || (head_valid_r && !pop);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r  <= '0;
      read_ptr_r   <= '0;
      stored_r     <= '0;
      head_valid_r <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (fetch) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      stored_r     <= stored_nxt;
      head_valid_r <= head_valid_nxt;
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANES(1)
  ) u_ram (
      .i_clk     (i_clk),
      .i_wr_en   (push),
      .i_wr_addr (write_ptr_r),
      .i_wr_data (i_push_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (fetch),
      .i_rd_addr (read_ptr_r),
      .o_rd_data (o_pop_data)
  );

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << ADDR_W))
    else $fatal(1, "dfh_dma_queue: DEPTH must be a power of two");
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) (32'(stored_r) + 32'(head_valid_r)) <= DEPTH;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_push_valid) |=> $stable(
        {write_ptr_r, read_ptr_r, stored_r, head_valid_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
