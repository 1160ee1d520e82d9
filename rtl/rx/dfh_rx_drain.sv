module dfh_rx_drain
  import dfh_pkg::*;
  import dfh_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // row count of every accepted packet, in arrival order
    input logic                   i_accept,
    input logic [ROW_COUNT_W-1:0] i_accept_rows,

    input logic         i_dec_valid,
    input action_e      i_dec_action,
    input drop_reason_e i_dec_reason,

    // payload reads of the fifo
    output logic                     o_row_req,
    output logic                     o_row_first,
    output logic [RX_ROW_ADDR_W-1:0] o_row_addr,
    input  logic                     i_row_grant,
    input  logic [        ROW_W-1:0] i_row_data,

    output logic [ ROW_PTR_W-1:0] o_free_ptr,
    output logic [DESC_PTR_W-1:0] o_done_ptr,
    output logic [DESC_PTR_W-1:0] o_dec_ptr,

    output logic             o_dlv_valid,
    input  logic             i_dlv_ready,
    output logic [TAG_W-1:0] o_dlv_tag,
    output logic [ROW_W-1:0] o_dlv_data,
    output logic             o_dlv_last,

    output logic             o_hold_valid,
    input  logic             i_hold_ready,
    output logic [TAG_W-1:0] o_hold_tag,
    output logic [ROW_W-1:0] o_hold_data,
    output logic             o_hold_last,

    output logic [NUM_PORT_COUNTERS-1:0] o_cnt_inc
);

  localparam int QUEUE_COUNT_W = $clog2(RX_DESC_DEPTH + 1);
  localparam int OUT_DEPTH = 4;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // decisions and row counts, both in arrival order
  logic                          action_valid;
  action_e                       action;
  logic    [$bits(action_e)-1:0] action_bits;
  logic                          rows_valid;
  logic    [    ROW_COUNT_W-1:0] rows;
  logic                          pop;
  logic                          action_ready;
  logic                          rows_ready;
  logic    [  QUEUE_COUNT_W-1:0] action_count;
  logic    [  QUEUE_COUNT_W-1:0] rows_count;

  dfh_fifo #(
      .WIDTH($bits(action_e)),
      .DEPTH(RX_DESC_DEPTH)
  ) u_action_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_dec_valid),
      .o_push_ready(action_ready),
      .i_push_data (i_dec_action),
      .o_pop_valid (action_valid),
      .i_pop_ready (pop),
      .o_pop_data  (action_bits),
      .o_count     (action_count)
  );

  dfh_fifo #(
      .WIDTH(ROW_COUNT_W),
      .DEPTH(RX_DESC_DEPTH)
  ) u_rows_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(i_accept),
      .o_push_ready(rows_ready),
      .i_push_data (i_accept_rows),
      .o_pop_valid (rows_valid),
      .i_pop_ready (pop),
      .o_pop_data  (rows),
      .o_count     (rows_count)
  );

  // decision counters
  always_comb begin
    o_cnt_inc = '0;
    if (i_dec_valid) begin
      case (i_dec_action)
        ACTION_DELIVER: o_cnt_inc[PORT_CNT_DELIVERED] = 1'b1;
        ACTION_HOLD: o_cnt_inc[PORT_CNT_HELD] = 1'b1;
        default: begin
          case (i_dec_reason)
            DROP_LOOKUP_MISS: o_cnt_inc[PORT_CNT_LOOKUP_MISS] = 1'b1;
            DROP_DISABLED: o_cnt_inc[PORT_CNT_DISABLED] = 1'b1;
            DROP_MALFORMED: o_cnt_inc[PORT_CNT_MALFORMED] = 1'b1;
            default: o_cnt_inc[PORT_CNT_DROPPED] = 1'b1;
          endcase
        end
      endcase
    end
  end

  // row stream of the oldest packet
  logic      [ DESC_PTR_W-1:0] dec_ptr_r;
  logic      [ DESC_PTR_W-1:0] done_ptr_r;
  logic      [  ROW_PTR_W-1:0] free_ptr_r;
  logic                        active_r;
  logic      [ROW_COUNT_W-1:0] rows_left_r;
  logic                        hold_r;
  logic                        head_valid;
  logic                        head_drop;
  logic                        head_hold;
  logic      [ROW_COUNT_W-1:0] head_rows;
  logic                        out_room;
  logic                        issue;
  logic                        read_pending_r;
  out_meta_t                   read_meta_r;
  logic      [OUT_COUNT_W-1:0] out_count;
  logic                        out_valid;
  logic                        out_ready;
  out_row_t                    out_row;
  out_row_t                    out_push;
  logic                        out_push_ready;

  assign action = action_e'(action_bits);
  assign head_valid = action_valid && rows_valid;
  assign head_drop = (action != ACTION_DELIVER) && (action != ACTION_HOLD);
  assign head_hold = active_r ? hold_r : (action == ACTION_HOLD);
  assign head_rows = active_r ? rows_left_r : rows;
  assign out_room = ((OUT_COUNT_W + 1)'(out_count) + (OUT_COUNT_W + 1)'(read_pending_r))
      < (OUT_COUNT_W + 1)'(OUT_DEPTH);

  assign o_row_req = (active_r || (head_valid && !head_drop)) && out_room;
  assign o_row_first = !active_r;
  assign o_row_addr = free_ptr_r[RX_ROW_ADDR_W-1:0];
  assign issue = o_row_req && i_row_grant;
  assign pop = !active_r && head_valid && (head_drop || issue);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_ptr_r      <= '0;
      done_ptr_r     <= '0;
      free_ptr_r     <= '0;
      active_r       <= 1'b0;
      rows_left_r    <= '0;
      hold_r         <= 1'b0;
      read_pending_r <= 1'b0;
    end else begin
      if (i_dec_valid) begin
        dec_ptr_r <= dec_ptr_r + 1'b1;
      end
      read_pending_r <= issue;
      if (pop && head_drop) begin
        free_ptr_r <= free_ptr_r + ROW_PTR_W'(rows);
        done_ptr_r <= done_ptr_r + 1'b1;
      end else if (issue) begin
        free_ptr_r <= free_ptr_r + 1'b1;
        if (head_rows == 1) begin
          active_r   <= 1'b0;
          done_ptr_r <= done_ptr_r + 1'b1;
        end else begin
          active_r    <= 1'b1;
          rows_left_r <= head_rows - 1'b1;
          hold_r      <= head_hold;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      read_meta_r.hold <= head_hold;
      read_meta_r.tag  <= done_ptr_r[TAG_W-1:0];
      read_meta_r.last <= (head_rows == 1);
    end
  end

  // output rows, delivered and held share one queue because both leave in arrival order
  always_comb begin
    out_push.meta = read_meta_r;
    out_push.data = i_row_data;
  end

  dfh_fifo #(
      .WIDTH($bits(out_row_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(read_pending_r),
      .o_push_ready(out_push_ready),
      .i_push_data (out_push),
      .o_pop_valid (out_valid),
      .i_pop_ready (out_ready),
      .o_pop_data  (out_row),
      .o_count     (out_count)
  );

  assign out_ready    = out_row.meta.hold ? i_hold_ready : i_dlv_ready;

  assign o_dlv_valid  = out_valid && !out_row.meta.hold;
  assign o_dlv_tag    = out_row.meta.tag;
  assign o_dlv_data   = out_row.data;
  assign o_dlv_last   = out_row.meta.last;
  assign o_hold_valid = out_valid && out_row.meta.hold;
  assign o_hold_tag   = out_row.meta.tag;
  assign o_hold_data  = out_row.data;
  assign o_hold_last  = out_row.meta.last;

  assign o_free_ptr   = free_ptr_r;
  assign o_done_ptr   = done_ptr_r;
  assign o_dec_ptr    = dec_ptr_r;

`ifndef SYNTHESIS
  property p_action_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> action_ready;
  endproperty
  a_action_room :
  assert property (p_action_room);

  property p_out_room;
    @(posedge i_clk) disable iff (!i_rst_n) read_pending_r |-> out_push_ready;
  endproperty
  a_out_room :
  assert property (p_out_room);

  property p_rows_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_accept |-> rows_ready;
  endproperty
  a_rows_room :
  assert property (p_rows_room);

  property p_decided_packet_known;
    @(posedge i_clk) disable iff (!i_rst_n) action_valid |-> rows_valid;
  endproperty
  a_decided_packet_known :
  assert property (p_decided_packet_known);

  property p_known_action;
    @(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> (i_dec_action != ACTION_RESERVED);
  endproperty
  a_known_action :
  assert property (p_known_action);

  property p_dlv_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_dlv_valid && !i_dlv_ready) |=> o_dlv_valid && $stable(
        o_dlv_data
    ) && $stable(
        o_dlv_tag
    ) && $stable(
        o_dlv_last
    );
  endproperty
  a_dlv_stable :
  assert property (p_dlv_stable);

  property p_hold_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_hold_valid && !i_hold_ready) |=> o_hold_valid && $stable(
        o_hold_data
    ) && $stable(
        o_hold_tag
    ) && $stable(
        o_hold_last
    );
  endproperty
  a_hold_stable :
  assert property (p_hold_stable);

  property p_counts_agree;
    @(posedge i_clk) disable iff (!i_rst_n) action_count <= rows_count;
  endproperty
  a_counts_agree :
  assert property (p_counts_agree);
`endif

endmodule
