module dfh_dma_stage
  import dfh_pkg::*;
  import dfh_dma_pkg::*;
#(
    parameter int BURST_DEPTH = 32,
    parameter int DATA_DEPTH  = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic      [1:0]                 i_row_valid,
    input logic      [1:0][OUT_DATA_W-1:0] i_row_data,
    input row_meta_t [1:0]                 i_row_meta,

    output logic [STAGE_PTR_W-1:0] o_free,

    output logic   o_burst_valid,
    input  logic   i_burst_pop,
    output burst_t o_burst,

    output logic                  o_data_valid,
    input  logic                  i_data_pop,
    output logic [AXI_DATA_W-1:0] o_data,
    output logic                  o_busy
);

  localparam int BURST_COUNT_W = $clog2(BURST_DEPTH + 1);
  localparam int DATA_COUNT_W = $clog2(DATA_DEPTH + 1);

  // row write, two rows land in different banks
  logic [STAGE_PTR_W-1:0] write_ptr_r;
  logic [STAGE_BANK_ADDR_W-1:0] second_addr;
  logic [STAGE_PTR_W-1:0] write_ptr_nxt;
  logic [OUT_DATA_W-1:0] first_data;
  row_meta_t first_meta;
  logic first_bank;
  logic write_any;
  logic write_both;
  logic [1:0] bank_wr_en;
  logic [1:0][STAGE_BANK_ADDR_W-1:0] bank_wr_addr;
  logic [1:0][OUT_DATA_W-1:0] bank_wr_data;
  logic [1:0][$bits(row_meta_t)-1:0] bank_wr_meta;

  assign write_any = |i_row_valid;
  assign write_both = &i_row_valid;
  assign first_data = i_row_valid[0] ? i_row_data[0] : i_row_data[1];
  assign first_meta = i_row_valid[0] ? i_row_meta[0] : i_row_meta[1];
  assign first_bank = write_ptr_r[0];
  assign second_addr = write_ptr_r[STAGE_BANK_ADDR_W:1] + STAGE_BANK_ADDR_W'(write_ptr_r[0]);
  assign write_ptr_nxt = write_ptr_r + STAGE_PTR_W'(i_row_valid[0]) + STAGE_PTR_W'(i_row_valid[1]);

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      if (first_bank == b[0]) begin
        bank_wr_en[b]   = write_any;
        bank_wr_addr[b] = write_ptr_r[STAGE_BANK_ADDR_W:1];
        bank_wr_data[b] = first_data;
        bank_wr_meta[b] = first_meta;
      end else begin
        bank_wr_en[b]   = write_both;
        bank_wr_addr[b] = second_addr;
        bank_wr_data[b] = i_row_data[1];
        bank_wr_meta[b] = i_row_meta[1];
      end
    end
  end

  // burst builder reads the row descriptions in order
  logic [STAGE_PTR_W-1:0] build_ptr_r;
  logic build_read;
  logic build_valid_r;
  logic build_bank_r;
  logic [1:0][$bits(row_meta_t)-1:0] meta_rd_data;
  row_meta_t meta;
  logic [BURST_COUNT_W-1:0] burst_count;
  logic burst_push;
  logic burst_push_ready;
  logic open_r;
  burst_t open_burst_r;
  logic [31:0] open_next_r;
  logic extend;

  assign build_read = (build_ptr_r != write_ptr_r) && (32'(burst_count) <= BURST_DEPTH - 2);
  assign meta = row_meta_t'(meta_rd_data[build_bank_r]);

  // rows join the open burst while they follow on in one ring and one 4 KiB page
  assign extend = open_r && build_valid_r && (meta.ring == open_burst_r.ring)
      && (meta.gen == open_burst_r.gen) && (meta.slot == open_next_r)
      && (meta.slot[SLOT_SHIFT-1:0] != '0);

  // an idle builder hands over its burst only when the address side runs dry
  assign burst_push = open_r && (build_valid_r ? !extend : (burst_count == '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r   <= '0;
      build_ptr_r   <= '0;
      build_valid_r <= 1'b0;
      open_r        <= 1'b0;
    end else begin
      write_ptr_r   <= write_ptr_nxt;
      build_valid_r <= build_read;
      if (build_read) begin
        build_ptr_r <= build_ptr_r + 1'b1;
      end
      if (build_valid_r) begin
        open_r <= 1'b1;
      end else if (burst_push) begin
        open_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (build_read) begin
      build_bank_r <= build_ptr_r[0];
    end
    if (build_valid_r) begin
      open_next_r <= meta.slot + 32'd1;
      if (extend) begin
        open_burst_r.last_beat <= open_burst_r.last_beat + 1'b1;
        if (meta.record_end) begin
          open_burst_r.producer_valid <= 1'b1;
          open_burst_r.producer       <= meta.slot + 32'd1;
          open_burst_r.records        <= open_burst_r.records + 1'b1;
        end
      end else begin
        open_burst_r.ring           <= meta.ring;
        open_burst_r.gen            <= meta.gen;
        open_burst_r.slot           <= meta.slot;
        open_burst_r.last_beat      <= '0;
        open_burst_r.producer_valid <= meta.record_end;
        open_burst_r.producer       <= meta.slot + 32'd1;
        open_burst_r.records        <= ITEMS_W'(meta.record_end);
      end
    end
  end

  dfh_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(burst_push),
      .o_push_ready(burst_push_ready),
      .i_push_data (open_burst_r),
      .o_pop_valid (o_burst_valid),
      .i_pop_ready (i_burst_pop),
      .o_pop_data  (o_burst),
      .o_count     (burst_count)
  );

  // row data reader, never ahead of the builder
  logic [STAGE_PTR_W-1:0] data_ptr_r;
  logic data_read;
  logic data_valid_r;
  logic data_bank_r;
  logic [1:0][OUT_DATA_W-1:0] data_rd_data;
  logic [DATA_COUNT_W-1:0] data_count;
  logic data_push_ready;
  logic [STAGE_PTR_W-1:0] free_nxt;

  assign free_nxt = STAGE_PTR_W'(STAGE_ROWS) - (write_ptr_nxt - data_ptr_r);
  assign data_read = (data_ptr_r != build_ptr_r)
      && ((32'(data_count) + 32'(data_valid_r)) < DATA_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_ptr_r   <= '0;
      data_valid_r <= 1'b0;
      o_free       <= STAGE_PTR_W'(STAGE_ROWS);
    end else begin
      data_valid_r <= data_read;
      if (data_read) begin
        data_ptr_r <= data_ptr_r + 1'b1;
      end
      o_free <= free_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (data_read) begin
      data_bank_r <= data_ptr_r[0];
    end
  end

  dfh_fifo #(
      .WIDTH(AXI_DATA_W),
      .DEPTH(DATA_DEPTH)
  ) u_data_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(data_valid_r),
      .o_push_ready(data_push_ready),
      .i_push_data (data_rd_data[data_bank_r]),
      .o_pop_valid (o_data_valid),
      .i_pop_ready (i_data_pop),
      .o_pop_data  (o_data),
      .o_count     (data_count)
  );

  // work in hand. Without rows arriving the free count changes only after a data read, which
  // data_valid_r already covers.
  assign o_busy = (write_ptr_r != data_ptr_r) || build_valid_r || data_valid_r || open_r
      || o_burst_valid || o_data_valid;

  // staging banks
  for (genvar b = 0; b < 2; b++) begin : g_bank
    dfh_ram_1r1w #(
        .DEPTH(STAGE_BANK_ROWS),
        .WIDTH(OUT_DATA_W),
        .LANES(1)
    ) u_data_ram (
        .i_clk     (i_clk),
        .i_wr_en   (bank_wr_en[b]),
        .i_wr_addr (bank_wr_addr[b]),
        .i_wr_data (bank_wr_data[b]),
        .i_wr_lanes(1'b1),
        .i_rd_en   (data_read && (data_ptr_r[0] == b[0])),
        .i_rd_addr (data_ptr_r[STAGE_BANK_ADDR_W:1]),
        .o_rd_data (data_rd_data[b])
    );

    dfh_ram_1r1w #(
        .DEPTH(STAGE_BANK_ROWS),
        .WIDTH($bits(row_meta_t)),
        .LANES(1)
    ) u_meta_ram (
        .i_clk     (i_clk),
        .i_wr_en   (bank_wr_en[b]),
        .i_wr_addr (bank_wr_addr[b]),
        .i_wr_data (bank_wr_meta[b]),
        .i_wr_lanes(1'b1),
        .i_rd_en   (build_read && (build_ptr_r[0] == b[0])),
        .i_rd_addr (build_ptr_r[STAGE_BANK_ADDR_W:1]),
        .o_rd_data (meta_rd_data[b])
    );
  end

`ifndef SYNTHESIS
  logic [STAGE_PTR_W-1:0] occupancy;

  assign occupancy = write_ptr_nxt - data_ptr_r;

  property p_no_overrun;
    @(posedge i_clk) disable iff (!i_rst_n) (32'(occupancy) <= STAGE_ROWS);
  endproperty
  a_no_overrun :
  assert property (p_no_overrun);

  property p_burst_room;
    @(posedge i_clk) disable iff (!i_rst_n) burst_push |-> burst_push_ready;
  endproperty
  a_burst_room :
  assert property (p_burst_room);

  property p_data_room;
    @(posedge i_clk) disable iff (!i_rst_n) data_valid_r |-> data_push_ready;
  endproperty
  a_data_room :
  assert property (p_data_room);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && (i_row_valid == '0)) |=> $stable(
        {write_ptr_r, build_ptr_r, build_valid_r, open_r, open_burst_r, open_next_r}
    ) && $stable(
        {data_ptr_r, data_valid_r, o_free, burst_count, data_count}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
