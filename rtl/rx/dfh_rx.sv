module dfh_rx
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,
    input logic i_test_mode,

    // power manager
    input  logic i_clk_en,
    output logic o_wake,
    output logic o_busy,

    input logic [TIME_W-1:0] i_ptp_time_ns,

    // mac receive
    input logic                  i_rx_tvalid,
    input logic [MAC_DATA_W-1:0] i_rx_tdata,
    input logic [MAC_KEEP_W-1:0] i_rx_tkeep,
    input logic                  i_rx_tlast,
    input logic                  i_rx_tuser,

    // summary to the port arbiter
    output logic         o_sum_valid,
    input  logic         i_sum_ready,
    output pkt_summary_t o_sum,

    // decision from the channel pipeline
    input logic           i_dec_valid,
    input port_decision_t i_dec,

    // delivered payload to dfh_out
    output logic             o_dlv_valid,
    input  logic             i_dlv_ready,
    output logic [TAG_W-1:0] o_dlv_tag,
    output logic [ROW_W-1:0] o_dlv_data,
    output logic             o_dlv_last,

    // held payload to dfh_buf
    output logic             o_hold_valid,
    input  logic             i_hold_ready,
    output logic [TAG_W-1:0] o_hold_tag,
    output logic [ROW_W-1:0] o_hold_data,
    output logic             o_hold_last,

    // port counter increments, one bit per port_counter_e
    output logic [NUM_PORT_COUNTERS-1:0] o_cnt_inc
);

  import dfh_rx_pkg::*;

  // everything past the input stage runs on the gated clock
  logic clk_gated;
  logic run;

  assign run = i_clk_en || i_test_mode;

  dfh_clk_gate u_clk_gate (
      .i_clk      (i_clk),
      .i_enable   (i_clk_en),
      .i_test_mode(i_test_mode),
      .o_clk      (clk_gated)
  );

  // input stage, always clocked
  logic      in_valid;
  mac_beat_t in_beat;

  dfh_rx_input u_input (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (i_init_done),
      .i_test_mode  (i_test_mode),
      .i_ptp_time_ns(i_ptp_time_ns),
      .i_rx_tvalid  (i_rx_tvalid),
      .i_rx_tdata   (i_rx_tdata),
      .i_rx_tkeep   (i_rx_tkeep),
      .i_rx_tlast   (i_rx_tlast),
      .i_rx_tuser   (i_rx_tuser),
      .i_clk_en     (i_clk_en),
      .i_run        (run),
      .o_beat_valid (in_valid),
      .o_beat       (in_beat),
      .o_wake       (o_wake)
  );

  // parse
  logic   beat_valid;
  beat_t  beat;
  frame_t frame;

  dfh_rx_parse u_parse (
      .i_clk       (clk_gated),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (in_valid),
      .i_in_beat   (in_beat),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .o_frame     (frame)
  );

  // checks and realignment
  logic                                chunk_valid;
  chunk_t                              chunk;
  logic                                frame_done;
  logic                                frame_wrote;
  logic        [    RX_ROW_ADDR_W-1:0] frame_first_row;
  logic                                room_fail;
  logic                                desc_room;
  logic                                accept;
  logic                                rewind;
  logic        [    RX_ROW_ADDR_W-1:0] rewind_row;
  sum_fields_t                         fields;
  logic        [      ROW_COUNT_W-1:0] rows;
  logic        [     WINDOW_BYTES-1:0] window_mask;
  logic        [NUM_PORT_COUNTERS-1:0] check_cnt_inc;
  logic        [       DESC_PTR_W-1:0] commit_ptr;
  logic        [       DESC_PTR_W-1:0] done_ptr;
  logic        [       DESC_PTR_W-1:0] dec_ptr;

  assign desc_room = ((commit_ptr - done_ptr) < DESC_PTR_W'(RX_DESC_DEPTH));

  dfh_rx_check u_check (
      .i_clk            (clk_gated),
      .i_rst_n          (i_rst_n),
      .i_beat_valid     (beat_valid),
      .i_beat           (beat),
      .i_frame          (frame),
      .o_chunk_valid    (chunk_valid),
      .o_chunk          (chunk),
      .o_frame_done     (frame_done),
      .i_frame_wrote    (frame_wrote),
      .i_frame_first_row(frame_first_row),
      .i_room_fail      (room_fail),
      .i_desc_room      (desc_room),
      .o_accept         (accept),
      .o_rewind         (rewind),
      .o_rewind_row     (rewind_row),
      .o_fields         (fields),
      .o_rows           (rows),
      .o_window_mask    (window_mask),
      .o_cnt_inc        (check_cnt_inc)
  );

  // payload rows
  logic                     wr_en;
  logic [RX_ROW_ADDR_W-1:0] wr_addr;
  logic [        ROW_W-1:0] wr_data;
  logic [    ROW_PTR_W-1:0] wr_ptr;
  logic [    ROW_PTR_W-1:0] free_ptr;
  logic [        ROW_W-1:0] first_row_data;

  dfh_rx_store u_store (
      .i_clk            (clk_gated),
      .i_rst_n          (i_rst_n),
      .i_chunk_valid    (chunk_valid),
      .i_chunk          (chunk),
      .i_free_ptr       (free_ptr),
      .i_frame_done     (frame_done),
      .o_frame_wrote    (frame_wrote),
      .o_frame_first_row(frame_first_row),
      .o_room_fail      (room_fail),
      .o_first_row_data (first_row_data),
      .i_rewind         (rewind),
      .i_rewind_row     (rewind_row),
      .o_wr_en          (wr_en),
      .o_wr_addr        (wr_addr),
      .o_wr_data        (wr_data),
      .o_wr_ptr         (wr_ptr)
  );

  // read port, shared by window reads and the payload stream
  logic                     sum_row_req;
  logic [RX_ROW_ADDR_W-1:0] sum_row_addr;
  logic                     sum_row_grant;
  logic                     drain_row_req;
  logic                     drain_row_first;
  logic [RX_ROW_ADDR_W-1:0] drain_row_addr;
  logic                     drain_row_grant;
  logic                     prefer_sum_r;
  logic                     rd_en;
  logic [RX_ROW_ADDR_W-1:0] rd_addr;
  logic [        ROW_W-1:0] rd_data;

  // a packet's first row goes ahead of a window read to keep the decision latency, later rows alternate
  always_comb begin
    drain_row_grant = drain_row_req && (!sum_row_req || drain_row_first || !prefer_sum_r);
    sum_row_grant   = sum_row_req && !drain_row_grant;
    rd_en           = drain_row_grant || sum_row_grant;
    rd_addr         = drain_row_grant ? drain_row_addr : sum_row_addr;
  end

  always_ff @(posedge clk_gated) begin
    if (!i_rst_n) begin
      prefer_sum_r <= 1'b0;
    end else if (drain_row_req && sum_row_req) begin
      prefer_sum_r <= drain_row_grant;
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(RX_FIFO_ROWS),
      .WIDTH(ROW_W)
  ) u_payload_ram (
      .i_clk     (clk_gated),
      .i_wr_en   (wr_en),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (rd_en),
      .i_rd_addr (rd_addr),
      .o_rd_data (rd_data)
  );

  // summaries
  desc_t desc;

  assign desc.first_row = rewind_row;
  assign desc.fields    = fields;

  dfh_rx_sum u_sum (
      .i_clk           (clk_gated),
      .i_rst_n         (i_rst_n),
      .i_accept        (accept),
      .i_desc          (desc),
      .i_window_mask   (window_mask),
      .i_first_row_data(first_row_data),
      .o_commit_ptr    (commit_ptr),
      .o_row_req       (sum_row_req),
      .o_row_addr      (sum_row_addr),
      .i_row_grant     (sum_row_grant),
      .i_row_data      (rd_data),
      .o_sum_valid     (o_sum_valid),
      .i_sum_ready     (i_sum_ready),
      .o_sum           (o_sum)
  );

  // decisions and payload out
  logic [NUM_PORT_COUNTERS-1:0] drain_cnt_inc;
  logic [           PORT_W-1:0] unused_dec_port;

  // the port field has already steered the decision to this unit
  assign unused_dec_port = i_dec.port;

  dfh_rx_drain u_drain (
      .i_clk        (clk_gated),
      .i_rst_n      (i_rst_n),
      .i_accept     (accept),
      .i_accept_rows(rows),
      .i_dec_valid  (i_dec_valid),
      .i_dec_action (i_dec.action),
      .i_dec_reason (i_dec.reason),
      .o_row_req    (drain_row_req),
      .o_row_first  (drain_row_first),
      .o_row_addr   (drain_row_addr),
      .i_row_grant  (drain_row_grant),
      .i_row_data   (rd_data),
      .o_free_ptr   (free_ptr),
      .o_done_ptr   (done_ptr),
      .o_dec_ptr    (dec_ptr),
      .o_dlv_valid  (o_dlv_valid),
      .i_dlv_ready  (i_dlv_ready),
      .o_dlv_tag    (o_dlv_tag),
      .o_dlv_data   (o_dlv_data),
      .o_dlv_last   (o_dlv_last),
      .o_hold_valid (o_hold_valid),
      .i_hold_ready (i_hold_ready),
      .o_hold_tag   (o_hold_tag),
      .o_hold_data  (o_hold_data),
      .o_hold_last  (o_hold_last),
      .o_cnt_inc    (drain_cnt_inc)
  );

  // counters
  logic [NUM_PORT_COUNTERS-1:0] cnt_inc_r;

  always_ff @(posedge clk_gated) begin
    if (!i_rst_n) begin
      cnt_inc_r <= '0;
    end else begin
      cnt_inc_r <= check_cnt_inc | drain_cnt_inc;
    end
  end

  assign o_cnt_inc = cnt_inc_r;

  // work in flight keeps the gated stages clocked
  logic [DRAIN_COUNT_W-1:0] drain_count_r;

  always_ff @(posedge clk_gated) begin
    if (!i_rst_n) begin
      drain_count_r <= '0;
    end else if (in_valid) begin
      drain_count_r <= DRAIN_COUNT_W'(DRAIN_CYCLES);
    end else if (drain_count_r != '0) begin
      drain_count_r <= drain_count_r - 1'b1;
    end
  end

  // A beat in the input stage counts as busy, and a beat at the MAC input wakes the port, so the
  // gated stages run in the cycle the beat leaves the input register.
  assign o_busy = in_valid || (drain_count_r != '0) || (wr_ptr != free_ptr)
      || (commit_ptr != done_ptr) || o_sum_valid || o_dlv_valid || o_hold_valid || (cnt_inc_r != '0);

`ifndef SYNTHESIS
  // summaries taken but not yet decided
  logic [DESC_PTR_W-1:0] taken_ptr_r;

  always_ff @(posedge clk_gated) begin
    if (!i_rst_n) begin
      taken_ptr_r <= '0;
    end else if (o_sum_valid && i_sum_ready) begin
      taken_ptr_r <= taken_ptr_r + 1'b1;
    end
  end

  // the gated stages may stop only when their pipeline is empty and their outputs idle
  property p_quiet_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) !o_busy |-> !(beat_valid || chunk_valid || frame_done
        || accept || rewind || (check_cnt_inc != '0) || (drain_cnt_inc != '0) || i_dec_valid);
  endproperty
  a_quiet_when_idle :
  assert property (p_quiet_when_idle);

  property p_stopped_outputs_idle;
    @(posedge i_clk) disable iff (!i_rst_n) !run |-> !(o_sum_valid || o_dlv_valid || o_hold_valid
        || (o_cnt_inc != '0) || i_dec_valid);
  endproperty
  a_stopped_outputs_idle :
  assert property (p_stopped_outputs_idle);

  property p_decision_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> (i_dec.tag == dec_ptr[TAG_W-1:0]);
  endproperty
  a_decision_in_order :
  assert property (p_decision_in_order);

  property p_decision_after_summary;
    @(posedge i_clk) disable iff (!i_rst_n) i_dec_valid |-> (dec_ptr != taken_ptr_r);
  endproperty
  a_decision_after_summary :
  assert property (p_decision_after_summary);

  property p_counter_sources_apart;
    @(posedge i_clk) disable iff (!i_rst_n) (check_cnt_inc & drain_cnt_inc) == '0;
  endproperty
  a_counter_sources_apart :
  assert property (p_counter_sources_apart);

  property p_live_packets;
    @(posedge i_clk) disable iff (!i_rst_n) (commit_ptr - done_ptr) <= DESC_PTR_W'(RX_DESC_DEPTH);
  endproperty
  a_live_packets :
  assert property (p_live_packets);

  property p_rows_live;
    @(posedge i_clk) disable iff (!i_rst_n) (wr_ptr - free_ptr) <= ROW_PTR_W'(RX_FIFO_ROWS);
  endproperty
  a_rows_live :
  assert property (p_rows_live);
`endif

endmodule
