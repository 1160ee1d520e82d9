module dfh_out_trim
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // entries selected in the previous cycle
    input logic                 i_sel_valid,
    input logic                 i_sel_marker,
    input logic [CHANNEL_W-1:0] i_sel_channel,
    input logic [    SEQ_W-1:0] i_sel_seq,
    input logic [  COUNT_W-1:0] i_sel_drop,

    // bounds of a selected marker after the trim, from the next-sequence table
    input logic [SEQ_W-1:0] i_mark_from,
    input logic [SEQ_W-1:0] i_mark_end,

    // trimmed marker records, in selection order
    output logic             o_trim_valid,
    output logic [SEQ_W-1:0] o_trim_seq,
    output logic [SEQ_W-1:0] o_trim_count,
    input  logic             i_trim_pop,

    // counter corrections
    output logic     o_fix_valid,
    output cnt_fix_t o_fix,

    output logic o_busy
);

  localparam int TRIM_DEPTH = ENTRY_FIFO_DEPTH;
  localparam int TRIM_FILL_W = $clog2(TRIM_DEPTH + 1);

  typedef struct packed {
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] count;
  } trim_t;

  // selections as the next-sequence table is written, then with the trimmed bounds
  logic                       write_valid_r;
  logic                       write_marker_r;
  logic     [  CHANNEL_W-1:0] write_channel_r;
  logic     [      SEQ_W-1:0] write_seq_r;
  logic     [    COUNT_W-1:0] write_drop_r;

  logic                       bound_valid_r;
  logic                       bound_marker_r;
  logic     [  CHANNEL_W-1:0] bound_channel_r;
  logic     [      SEQ_W-1:0] bound_seq_r;
  logic     [    COUNT_W-1:0] bound_drop_r;
  logic     [           32:0] bound_lost_low;
  logic     [           32:0] bound_count_low;
  logic                       bound_trimmed;

  // differences, in halves over two cycles
  logic                       diff_fix_r;
  logic                       diff_marker_r;
  logic     [  CHANNEL_W-1:0] diff_channel_r;
  logic     [    COUNT_W-1:0] diff_drop_r;
  logic     [      SEQ_W-1:0] diff_from_r;
  logic     [           31:0] diff_seq_high_r;
  logic     [           31:0] diff_end_high_r;
  logic     [           31:0] diff_lost_low_r;
  logic                       diff_lost_borrow_r;
  logic     [           31:0] diff_count_low_r;
  logic                       diff_count_borrow_r;
  logic     [      SEQ_W-1:0] diff_lost;
  logic     [      SEQ_W-1:0] diff_count;

  logic                       trim_ready;
  trim_t                      trim_push;
  trim_t                      trim_head;
  // the fifo cannot overflow, so only its ready is checked
  /* verilator lint_off UNUSEDSIGNAL */
  logic     [TRIM_FILL_W-1:0] trim_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  logic                       fix_valid_r;
  cnt_fix_t                   fix_r;

  // only markers and trimmed recovered packets go on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      bound_valid_r <= 1'b0;
    end else begin
      write_valid_r <= i_sel_valid && (i_sel_marker || (i_sel_drop != '0));
      bound_valid_r <= write_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sel_valid) begin
      write_marker_r  <= i_sel_marker;
      write_channel_r <= i_sel_channel;
      write_seq_r     <= i_sel_seq;
      write_drop_r    <= i_sel_drop;
    end
    if (write_valid_r) begin
      bound_marker_r  <= write_marker_r;
      bound_channel_r <= write_channel_r;
      bound_seq_r     <= write_seq_r;
      bound_drop_r    <= write_drop_r;
    end
  end

  // low halves
  assign bound_lost_low  = {1'b0, i_mark_from[31:0]} - {1'b0, bound_seq_r[31:0]};
  assign bound_count_low = {1'b0, i_mark_end[31:0]} - {1'b0, i_mark_from[31:0]};
  assign bound_trimmed   = (i_mark_from != bound_seq_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      diff_fix_r    <= 1'b0;
      diff_marker_r <= 1'b0;
    end else begin
      diff_fix_r    <= bound_valid_r && (!bound_marker_r || bound_trimmed);
      diff_marker_r <= bound_valid_r && bound_marker_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bound_valid_r) begin
      diff_channel_r      <= bound_channel_r;
      diff_drop_r         <= bound_marker_r ? '0 : bound_drop_r;
      diff_from_r         <= i_mark_from;
      diff_seq_high_r     <= bound_seq_r[63:32];
      diff_end_high_r     <= i_mark_end[63:32];
      diff_lost_low_r     <= bound_lost_low[31:0];
      diff_lost_borrow_r  <= bound_lost_low[32];
      diff_count_low_r    <= bound_count_low[31:0];
      diff_count_borrow_r <= bound_count_low[32];
    end
  end

  // high halves
  assign diff_lost = {
    diff_from_r[63:32] - diff_seq_high_r - 32'(diff_lost_borrow_r), diff_lost_low_r
  };
  assign diff_count = {
    diff_end_high_r - diff_from_r[63:32] - 32'(diff_count_borrow_r), diff_count_low_r
  };

  assign trim_push = '{seq: diff_from_r, count: diff_count};

  dfh_fifo #(
      .WIDTH($bits(trim_t)),
      .DEPTH(TRIM_DEPTH)
  ) u_trim_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(diff_marker_r),
      .o_push_ready(trim_ready),
      .i_push_data (trim_push),
      .o_pop_valid (o_trim_valid),
      .i_pop_ready (i_trim_pop),
      .o_pop_data  (trim_head),
      .o_count     (trim_fill)
  );

  assign o_trim_seq   = trim_head.seq;
  assign o_trim_count = trim_head.count;

  // a marker takes its trimmed sequences out of LOST, a packet its dropped messages out of RECOVERED
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fix_valid_r <= 1'b0;
    end else begin
      fix_valid_r <= diff_fix_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (diff_fix_r) begin
      fix_r.channel   <= diff_channel_r;
      fix_r.lost      <= diff_marker_r ? diff_lost : '0;
      fix_r.recovered <= diff_drop_r;
    end
  end

  assign o_fix_valid = fix_valid_r;
  assign o_fix = fix_r;

  assign o_busy = write_valid_r || bound_valid_r || diff_fix_r || diff_marker_r || fix_valid_r;

`ifndef SYNTHESIS
  // every marker in the entry fifo has room for its trim
  property p_trim_room;
    @(posedge i_clk) disable iff (!i_rst_n) diff_marker_r |-> trim_ready;
  endproperty
  a_trim_room :
  assert property (p_trim_room);

  property p_trim_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_trim_pop |-> o_trim_valid;
  endproperty
  a_trim_pop_valid :
  assert property (p_trim_pop_valid);

  property p_trim_within;
    @(posedge i_clk) disable iff (!i_rst_n) (bound_valid_r && bound_marker_r)
        |-> ((i_mark_from >= bound_seq_r) && (i_mark_from <= i_mark_end));
  endproperty
  a_trim_within :
  assert property (p_trim_within);
`endif

endmodule
