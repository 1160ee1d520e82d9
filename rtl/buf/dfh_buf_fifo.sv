module dfh_buf_fifo #(
    parameter  int WIDTH   = 32,
    parameter  int DEPTH   = 256,
    localparam int COUNT_W = $clog2(DEPTH + 1),
    localparam int PTR_W   = $clog2(DEPTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push_valid,
    output logic               o_push_ready,
    input  logic [  WIDTH-1:0] i_push_data,
    output logic               o_pop_valid,
    input  logic               i_pop_ready,
    output logic [  WIDTH-1:0] o_pop_data,
    output logic [COUNT_W-1:0] o_count,
    output logic               o_busy
);

  localparam int HEAD_DEPTH = 4;

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_less_r;
  logic [COUNT_W-1:0] stored_r;
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic read_pending_r;
  logic [HEAD_DEPTH-1:0][WIDTH-1:0] head_r;
  logic [1:0] head_index_r;
  logic [2:0] head_count_r;
  logic [2:0] head_count_less_r;

  logic push;
  logic pop;
  logic head_room;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic insert;
  logic [WIDTH-1:0] insert_data;
  logic [WIDTH-1:0] ram_rd_data;
  logic [COUNT_W-1:0] count_kept;
  logic [COUNT_W-1:0] count_popped;
  logic [COUNT_W-1:0] count_less_kept;
  logic [COUNT_W-1:0] count_less_popped;
  logic [2:0] head_count_kept;
  logic [2:0] head_count_popped;
  logic [2:0] head_count_less_kept;
  logic [2:0] head_count_less_popped;

  assign o_push_ready = (count_r != COUNT_W'(DEPTH));
  assign o_pop_valid = (head_count_r != '0);
  assign o_pop_data = head_r[head_index_r];
  assign o_count = count_r;

  assign push = i_push_valid && o_push_ready;
  assign pop = o_pop_valid && i_pop_ready;

  // the ram read uses registered state only, so a late pop never reaches the ram enable.
  // three rows kept ahead still allow one pop per cycle
  assign head_room = ((head_count_r + 3'(read_pending_r)) < 3'd3);
  assign bypass = push && (stored_r == '0) && !read_pending_r && head_room;
  assign ram_write = push && !bypass;
  assign ram_read = (stored_r != '0) && head_room;

  assign insert = bypass || read_pending_r;

  // a full head with rows behind it waits without any change
  assign o_busy = ram_read || read_pending_r;
  assign insert_data = read_pending_r ? ram_rd_data : i_push_data;

  // A pop can arrive late, so it only selects between the two outcomes. Each count less one is
  // kept in its own flops, because synthesis folds a late select between two sums of the same
  // count back into one carry chain that starts at the select.
  assign count_kept = push ? count_r + 1'b1 : count_r;
  assign count_popped = push ? count_r : count_less_r;
  assign count_less_kept = push ? count_r : count_less_r;
  assign count_less_popped = push ? count_less_r : count_less_r - 1'b1;
  assign head_count_kept = insert ? head_count_r + 1'b1 : head_count_r;
  assign head_count_popped = insert ? head_count_r : head_count_less_r;
  assign head_count_less_kept = insert ? head_count_r : head_count_less_r;
  assign head_count_less_popped = insert ? head_count_less_r : head_count_less_r - 1'b1;

  dfh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk     (i_clk),
      .i_wr_en   (ram_write),
      .i_wr_addr (wr_ptr_r),
      .i_wr_data (i_push_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (ram_read),
      .i_rd_addr (rd_ptr_r),
      .o_rd_data (ram_rd_data)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r        <= '0;
      stored_r       <= '0;
      wr_ptr_r       <= '0;
      rd_ptr_r       <= '0;
      read_pending_r <= 1'b0;
      head_index_r   <= '0;
      head_count_r   <= '0;
    end else begin
      count_r        <= pop ? count_popped : count_kept;
      stored_r       <= stored_r + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      wr_ptr_r       <= wr_ptr_r + PTR_W'(ram_write);
      rd_ptr_r       <= rd_ptr_r + PTR_W'(ram_read);
      read_pending_r <= ram_read;
      head_index_r   <= head_index_r + 2'(pop);
      head_count_r   <= pop ? head_count_popped : head_count_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_less_r      <= '1;
      head_count_less_r <= '1;
    end else begin
      count_less_r      <= pop ? count_less_popped : count_less_kept;
      head_count_less_r <= pop ? head_count_less_popped : head_count_less_kept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (insert) begin
      head_r[head_index_r+head_count_r[1:0]] <= insert_data;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $fatal(1, "dfh_buf_fifo: DEPTH must be a power of two");
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> o_push_ready;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_count_adds_up;
    @(posedge i_clk) disable iff (!i_rst_n)
        count_r == stored_r + COUNT_W'(read_pending_r) + COUNT_W'(head_count_r);
  endproperty
  a_count_adds_up :
  assert property (p_count_adds_up);

  property p_count_less;
    @(posedge i_clk) disable iff (!i_rst_n)
        (count_less_r == count_r - 1'b1) && (head_count_less_r == head_count_r - 1'b1);
  endproperty
  a_count_less :
  assert property (p_count_less);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_push_valid && !pop) |=> $stable(
        {count_r, stored_r, wr_ptr_r, rd_ptr_r, read_pending_r, head_index_r, head_count_r, head_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  property p_head_limit;
    @(posedge i_clk) disable iff (!i_rst_n) head_count_r <= 3'(HEAD_DEPTH);
  endproperty
  a_head_limit :
  assert property (p_head_limit);
`endif

endmodule
