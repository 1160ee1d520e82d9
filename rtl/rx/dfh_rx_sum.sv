module dfh_rx_sum
  import dfh_pkg::*;
  import dfh_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // accepted frame
    input logic                     i_accept,
    input desc_t                    i_desc,
    input logic  [WINDOW_BYTES-1:0] i_window_mask,
    input logic  [       ROW_W-1:0] i_first_row_data,

    output logic [DESC_PTR_W-1:0] o_commit_ptr,

    // window reads of the payload fifo
    output logic                     o_row_req,
    output logic [RX_ROW_ADDR_W-1:0] o_row_addr,
    input  logic                     i_row_grant,
    input  logic [        ROW_W-1:0] i_row_data,

    output logic         o_sum_valid,
    input  logic         i_sum_ready,
    output pkt_summary_t o_sum
);

  localparam int SUM_DEPTH = 2;
  localparam int SUM_COUNT_W = $clog2(SUM_DEPTH + 1);

  logic  [DESC_PTR_W-1:0] commit_ptr_r;
  logic  [DESC_PTR_W-1:0] sum_ptr_r;
  desc_t                  desc_out;
  logic                   read_issue;

  // descriptor queue

  dfh_ram_1r1w #(
      .DEPTH(RX_DESC_DEPTH),
      .WIDTH($bits(desc_t))
  ) u_desc_ram (
      .i_clk     (i_clk),
      .i_wr_en   (i_accept),
      .i_wr_addr (commit_ptr_r[DESC_ADDR_W-1:0]),
      .i_wr_data (i_desc),
      .i_wr_lanes(1'b1),
      .i_rd_en   (read_issue),
      .i_rd_addr (sum_ptr_r[DESC_ADDR_W-1:0]),
      .o_rd_data (desc_out)
  );

  // summary fifo
  logic                           push;
  pkt_summary_t                   push_data;
  logic                           push_ready;
  logic         [SUM_COUNT_W-1:0] sum_count;

  dfh_fifo #(
      .WIDTH($bits(pkt_summary_t)),
      .DEPTH(SUM_DEPTH)
  ) u_sum_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(push),
      .o_push_ready(push_ready),
      .i_push_data (push_data),
      .o_pop_valid (o_sum_valid),
      .i_pop_ready (i_sum_ready),
      .o_pop_data  (o_sum),
      .o_count     (sum_count)
  );

  // reader for packets whose summary could not go straight out
  logic                           lookup_valid_r;
  logic        [       TAG_W-1:0] lookup_tag_r;
  logic                           window_valid_r;
  logic        [       TAG_W-1:0] window_tag_r;
  sum_fields_t                    window_fields_r;
  logic        [WINDOW_BYTES-1:0] window_mask_r;
  logic                           lookup_done;
  logic        [ SUM_COUNT_W+1:0] reserved;
  logic                           direct;

  assign reserved = (SUM_COUNT_W + 2)'(sum_count) + (SUM_COUNT_W + 2)'(lookup_valid_r)
      + (SUM_COUNT_W + 2)'(window_valid_r);
  assign direct = i_accept && (sum_ptr_r == commit_ptr_r) && !lookup_valid_r && !window_valid_r
      && (sum_count < SUM_COUNT_W'(SUM_DEPTH));
  assign lookup_done = lookup_valid_r && i_row_grant;
  assign read_issue = (sum_ptr_r != commit_ptr_r) && (!lookup_valid_r || lookup_done)
      && (reserved < (SUM_COUNT_W + 2)'(SUM_DEPTH));

  assign o_row_req = lookup_valid_r;
  assign o_row_addr = desc_out.first_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_ptr_r   <= '0;
      sum_ptr_r      <= '0;
      lookup_valid_r <= 1'b0;
      window_valid_r <= 1'b0;
    end else begin
      if (i_accept) begin
        commit_ptr_r <= commit_ptr_r + 1'b1;
      end
      if (read_issue || direct) begin
        sum_ptr_r <= sum_ptr_r + 1'b1;
      end
      if (read_issue) begin
        lookup_valid_r <= 1'b1;
      end else if (lookup_done) begin
        lookup_valid_r <= 1'b0;
      end
      window_valid_r <= lookup_done;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_issue) begin
      lookup_tag_r <= sum_ptr_r[TAG_W-1:0];
    end
    if (lookup_done) begin
      window_tag_r <= lookup_tag_r;
      window_fields_r <= desc_out.fields;
      window_mask_r <= byte_mask(desc_out.fields.payload_len);
    end
  end

  always_comb begin
    push = direct || window_valid_r;
    if (window_valid_r) begin
      push_data.src_ip      = window_fields_r.src_ip;
      push_data.dst_ip      = window_fields_r.dst_ip;
      push_data.dst_port    = window_fields_r.dst_port;
      push_data.payload_len = window_fields_r.payload_len;
      push_data.timestamp   = window_fields_r.timestamp;
      push_data.tag         = window_tag_r;
      push_data.window      = i_row_data & expand_mask(window_mask_r);
    end else begin
      push_data.src_ip      = i_desc.fields.src_ip;
      push_data.dst_ip      = i_desc.fields.dst_ip;
      push_data.dst_port    = i_desc.fields.dst_port;
      push_data.payload_len = i_desc.fields.payload_len;
      push_data.timestamp   = i_desc.fields.timestamp;
      push_data.tag         = commit_ptr_r[TAG_W-1:0];
      push_data.window      = i_first_row_data & expand_mask(i_window_mask);
    end
  end

  assign o_commit_ptr = commit_ptr_r;

`ifndef SYNTHESIS
  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n) push |-> push_ready;
  endproperty
  a_push_room :
  assert property (p_push_room);

  property p_one_push;
    @(posedge i_clk) disable iff (!i_rst_n) !(direct && window_valid_r);
  endproperty
  a_one_push :
  assert property (p_one_push);

  property p_sum_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_sum_valid && !i_sum_ready) |=> o_sum_valid && $stable(
        o_sum
    );
  endproperty
  a_sum_stable :
  assert property (p_sum_stable);
`endif

endmodule
