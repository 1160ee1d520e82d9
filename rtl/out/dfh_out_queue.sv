module dfh_out_queue #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int SKID  = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_push_data,

    output logic             o_head_valid,
    output logic [WIDTH-1:0] o_head,
    input  logic             i_pop,

    output logic o_low_room
);

  localparam int ADDR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam int PREFETCH_DEPTH = 4;
  localparam int PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int TOTAL_W = COUNT_W + 1;

  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] ram_count_nxt;
  logic read_pending_r;
  logic low_room_r;

  logic ram_empty;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [WIDTH-1:0] ram_rd_data;

  logic prefetch_push;
  logic [WIDTH-1:0] prefetch_data;
  logic prefetch_pop;
  logic [PREFETCH_DEPTH-1:0][WIDTH-1:0] prefetch_r;
  logic [PREFETCH_DEPTH-1:0][WIDTH-1:0] prefetch_shifted;
  logic [PREFETCH_COUNT_W-1:0] prefetch_count_r;
  logic [PREFETCH_COUNT_W-1:0] prefetch_fill;
  logic [TOTAL_W-1:0] total_nxt;

  // an entry skips the ram when nothing older is stored there
  assign ram_empty = (ram_count_r == '0);
  assign bypass = i_push && ram_empty && !read_pending_r
      && (prefetch_count_r < PREFETCH_COUNT_W'(PREFETCH_DEPTH));
  assign ram_write = i_push && !bypass;
  assign ram_read = !ram_empty
      && ((prefetch_count_r + PREFETCH_COUNT_W'(read_pending_r)) < PREFETCH_COUNT_W'(PREFETCH_DEPTH));

  dfh_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .LANES(1)
  ) u_ram (
      .i_clk     (i_clk),
      .i_wr_en   (ram_write),
      .i_wr_addr (wr_addr_r),
      .i_wr_data (i_push_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (ram_read),
      .i_rd_addr (rd_addr_r),
      .o_rd_data (ram_rd_data)
  );

  // prefetch stage
  assign prefetch_push = read_pending_r || bypass;
  assign prefetch_data = read_pending_r ? ram_rd_data : i_push_data;

  // The prefetch entries shift toward the head on a pop, so the head is a register and every
  // entry bit is one three-way mux instead of a write enable and a read mux.
  assign prefetch_pop  = i_pop && o_head_valid;
  assign prefetch_fill = prefetch_count_r - PREFETCH_COUNT_W'(prefetch_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prefetch_count_r <= '0;
    end else begin
      prefetch_count_r <= prefetch_fill + PREFETCH_COUNT_W'(prefetch_push);
    end
  end

  assign prefetch_shifted = prefetch_pop ? (prefetch_r >> WIDTH) : prefetch_r;

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < PREFETCH_DEPTH; e++) begin
      prefetch_r[e] <= (prefetch_push && (prefetch_fill == PREFETCH_COUNT_W'(e))) ? prefetch_data
          : prefetch_shifted[e];
    end
  end

  assign o_head_valid = (prefetch_count_r != '0);
  assign o_head = prefetch_r[0];

  // occupancy
  always_comb begin
    ram_count_nxt = ram_count_r;
    if (ram_write && !ram_read) begin
      ram_count_nxt = ram_count_r + 1'b1;
    end else if (!ram_write && ram_read) begin
      ram_count_nxt = ram_count_r - 1'b1;
    end
  end

  assign total_nxt = TOTAL_W'(ram_count_nxt) + TOTAL_W'(ram_read)
      + TOTAL_W'(prefetch_count_r) + TOTAL_W'(prefetch_push) - TOTAL_W'(i_pop && o_head_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r      <= '0;
      rd_addr_r      <= '0;
      ram_count_r    <= '0;
      read_pending_r <= 1'b0;
      low_room_r     <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_addr_r <= wr_addr_r + 1'b1;
      end
      if (ram_read) begin
        rd_addr_r <= rd_addr_r + 1'b1;
      end
      ram_count_r    <= ram_count_nxt;
      read_pending_r <= ram_read;
      low_room_r     <= (total_nxt > TOTAL_W'(DEPTH - SKID));
    end
  end

  assign o_low_room = low_room_r;

`ifndef SYNTHESIS
  initial begin
    assert (DEPTH == (1 << ADDR_W))
    else $fatal(1, "dfh_out_queue: DEPTH must be a power of two");
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) ram_write |-> (ram_count_r < COUNT_W'(DEPTH)) || ram_read;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_prefetch_room;
    @(posedge i_clk) disable iff (!i_rst_n)
        prefetch_push |-> (prefetch_count_r < PREFETCH_COUNT_W'(PREFETCH_DEPTH));
  endproperty
  a_prefetch_room :
  assert property (p_prefetch_room);

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_head_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid);
`endif

endmodule
