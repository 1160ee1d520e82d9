module dfh_rcv_intake
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic        [GAP_UPDATES-1:0] i_upd_valid,
    input gap_update_t [GAP_UPDATES-1:0] i_upd,

    output logic       o_valid,
    input  logic       i_ready,
    output upd_entry_t o_entry
);

  localparam int PTR_W = $clog2(UPDATE_DEPTH);
  localparam int FILL_W = PTR_W + 1;
  localparam int IN_COUNT_W = $clog2(GAP_UPDATES + 1);

  upd_entry_t entries[UPDATE_DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [FILL_W-1:0] count_r;
  logic [IN_COUNT_W-1:0] in_count;
  logic pop;

  // keep only the fields the engine uses
  function automatic upd_entry_t compact(input gap_update_t update);
    upd_entry_t entry;
    entry.op = update.op;
    entry.channel = update.channel;
    entry.record = update.record;
    entry.tag = update.tag;
    entry.parent = update.parent;
    entry.start = update.start;
    entry.end_seq = update.end_seq;
    entry.session_id = update.session_id;
    entry.mode = update.cfg.recovery_mode;
    entry.session = update.cfg.recovery_session;
    entry.reply_port = update.cfg.reply_port;
    entry.line_wait_us = update.cfg.line_wait_us;
    entry.gap_bound_us = update.cfg.gap_bound_us;
    return entry;
  endfunction

  always_comb begin
    in_count = '0;
    for (int lane = 0; lane < GAP_UPDATES; lane++) begin
      in_count = in_count + IN_COUNT_W'(i_upd_valid[lane]);
    end
  end

  assign o_valid = (count_r != '0);
  assign o_entry = entries[rd_ptr_r];
  assign pop = o_valid && i_ready;

  // valid lanes are packed in lane order behind the write pointer
  always_ff @(posedge i_clk) begin
    logic [PTR_W-1:0] position;
    position = wr_ptr_r;
    for (int lane = 0; lane < GAP_UPDATES; lane++) begin
      if (i_upd_valid[lane]) begin
        entries[position] <= compact(i_upd[lane]);
        position = position + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(in_count);
      rd_ptr_r <= rd_ptr_r + PTR_W'(pop);
      count_r  <= count_r + FILL_W'(in_count) - FILL_W'(pop);
    end
  end

`ifndef SYNTHESIS
  // there is no backpressure toward the channel pipeline
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
        (32'(count_r) + 32'(in_count) - 32'(pop)) <= UPDATE_DEPTH;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_head_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> $stable(
        o_entry
    );
  endproperty
  a_head_stable :
  assert property (p_head_stable);
`endif

endmodule
