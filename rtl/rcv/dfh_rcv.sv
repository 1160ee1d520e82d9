module dfh_rcv
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
#(
    parameter int LAG_LIMIT = 8
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // time, from the always-clocked time base
    input logic [TICK_W-1:0] i_now_us,
    input logic              i_step,
    input logic              i_long_stop,

    // gap updates from the channel pipeline
    input logic        [GAP_UPDATES-1:0] i_upd_valid,
    input gap_update_t [GAP_UPDATES-1:0] i_upd,

    // expiries into the channel pipeline
    output logic       o_event_valid,
    input  logic       i_event_ready,
    output seq_event_t o_event,

    // request frames
    output logic                  o_req_tvalid,
    input  logic                  i_req_tready,
    output logic [REQ_DATA_W-1:0] o_req_tdata,
    output logic [REQ_KEEP_W-1:0] o_req_tkeep,
    output logic                  o_req_tlast,
    output logic [    PORT_W-1:0] o_req_tdest,

    // register window 0x03000 to 0x04FFF, from dfh_csr
    input  logic                  i_reg_valid,
    output logic                  o_reg_ready,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [          31:0] i_reg_wdata,
    output logic                  o_reg_rvalid,
    output logic [          31:0] o_reg_rdata,

    // the update queue is filling, toward the issue stall
    output logic o_stall,
    output logic o_busy
);

  session_cfg_t [NUM_SESSIONS-1:0] sessions;

  // update queue
  logic upd_hold;
  logic upd_read;
  logic upd_read_timer;
  logic [GAP_REC_W-1:0] upd_read_record;
  logic upd_valid;
  upd_entry_t upd;
  logic intake_busy;

  dfh_rcv_intake u_intake (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_now_us     (i_now_us),
      .i_upd_valid  (i_upd_valid),
      .i_upd        (i_upd),
      .i_hold       (upd_hold),
      .o_read       (upd_read),
      .o_read_timer (upd_read_timer),
      .o_read_record(upd_read_record),
      .o_valid      (upd_valid),
      .o_entry      (upd),
      .o_stall      (o_stall),
      .o_busy       (intake_busy)
  );

  // record rams, written in update order and read by the builder
  logic rec_rd_en;
  logic [GAP_REC_W-1:0] rec_rd_addr;
  rec_bounds_t bounds_rd;
  rec_info_t info_rd;
  logic bounds_wr_en;
  logic info_wr_en;
  rec_info_t info_wr_data;

  assign bounds_wr_en = upd_valid && (upd.op != GUPD_CLOSE);
  assign info_wr_en = upd_valid && ((upd.op == GUPD_OPEN) || (upd.op == GUPD_SPLIT));

  // The first cursor of a split's upper part is its end. A round of the lower part that has not
  // built its last request makes the upper part join from its own start, and an ended one has
  // asked for all of it.
  assign info_wr_data = '{
          cursor: (upd.op == GUPD_SPLIT) ? upd.end_seq : upd.start,
          session_id: upd.session_id,
          reply_port: upd.reply_port,
          mode: upd.mode,
          session: upd.session
      };

  dfh_ram_1r1w #(
      .DEPTH(NUM_GAP_RECORDS),
      .WIDTH($bits(rec_bounds_t)),
      .LANES(1)
  ) u_bounds_ram (
      .i_clk     (i_clk),
      .i_wr_en   (bounds_wr_en),
      .i_wr_addr (upd.record),
      .i_wr_data ({upd.end_seq, upd.start}),
      .i_wr_lanes(1'b1),
      .i_rd_en   (rec_rd_en),
      .i_rd_addr (rec_rd_addr),
      .o_rd_data (bounds_rd)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_GAP_RECORDS),
      .WIDTH($bits(rec_info_t)),
      .LANES(1)
  ) u_info_ram (
      .i_clk     (i_clk),
      .i_wr_en   (info_wr_en),
      .i_wr_addr (upd.record),
      .i_wr_data (info_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (rec_rd_en),
      .i_rd_addr (rec_rd_addr),
      .o_rd_data (info_rd)
  );

  // timer wheel
  logic wheel_event_valid;
  logic event_push_ready;
  seq_event_t wheel_event;
  logic [$clog2(EVENT_DEPTH+1)-1:0] event_count;
  logic wheel_job_valid;
  logic wheel_job_ready;
  logic [GAP_REC_W-1:0] wheel_job;
  job_ack_t job_ack;
  logic [NUM_GAP_RECORDS-1:0] rec_valid;
  logic [NUM_GAP_RECORDS-1:0] rec_want;
  logic [NUM_GAP_RECORDS-1:0] rec_restart;
  logic wheel_busy;

  dfh_rcv_wheel #(
      .RECORDS  (NUM_GAP_RECORDS),
      .SLOT_BITS(SLOT_W),
      .LAG_LIMIT(LAG_LIMIT)
  ) u_wheel (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sessions   (sessions),
      .i_now_us     (i_now_us),
      .i_step       (i_step),
      .o_hold_update(upd_hold),
      .i_read       (upd_read),
      .i_read_timer (upd_read_timer),
      .i_read_record(upd_read_record),
      .i_upd_valid  (upd_valid),
      .i_upd        (upd),
      .o_event_valid(wheel_event_valid),
      .i_event_ready(event_push_ready),
      .o_event      (wheel_event),
      .o_job_valid  (wheel_job_valid),
      .i_job_ready  (wheel_job_ready),
      .o_job        (wheel_job),
      .i_job_ack    (job_ack),
      .o_rec_valid  (rec_valid),
      .o_rec_want   (rec_want),
      .o_rec_restart(rec_restart),
      .o_busy       (wheel_busy)
  );

  // expiries wait here for the event slot
  dfh_fifo #(
      .WIDTH($bits(seq_event_t)),
      .DEPTH(EVENT_DEPTH)
  ) u_event_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(wheel_event_valid),
      .o_push_ready(event_push_ready),
      .i_push_data (wheel_event),
      .o_pop_valid (o_event_valid),
      .i_pop_ready (i_event_ready),
      .o_pop_data  (o_event),
      .o_count     (event_count)
  );

  // request jobs, a requeue from the builder goes first
  logic job_push_valid;
  logic job_push_ready;
  logic [GAP_REC_W-1:0] job_push;
  logic job_valid;
  logic job_ready;
  logic [GAP_REC_W-1:0] job;
  logic requeue_valid;
  logic [GAP_REC_W-1:0] requeue;
  logic [$clog2(JOB_DEPTH+1)-1:0] job_count;

  assign job_push_valid = requeue_valid || wheel_job_valid;
  assign job_push = requeue_valid ? requeue : wheel_job;
  assign wheel_job_ready = job_push_ready && !requeue_valid;

  dfh_fifo #(
      .WIDTH(GAP_REC_W),
      .DEPTH(JOB_DEPTH)
  ) u_job_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(job_push_valid),
      .o_push_ready(job_push_ready),
      .i_push_data (job_push),
      .o_pop_valid (job_valid),
      .i_pop_ready (job_ready),
      .o_pop_data  (job),
      .o_count     (job_count)
  );

  // registers and templates
  logic [NUM_SESSIONS-1:0] bucket_restart;
  logic regs_busy;
  logic tpl_rd_en;
  logic [SESSION_W-1:0] tpl_rd_session;
  logic [TEMPLATE_W-1:0] tpl_data;

  dfh_rcv_regs u_regs (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .o_init_done     (o_init_done),
      .i_reg_valid     (i_reg_valid),
      .o_reg_ready     (o_reg_ready),
      .i_reg_write     (i_reg_write),
      .i_reg_addr      (i_reg_addr),
      .i_reg_wdata     (i_reg_wdata),
      .o_reg_rvalid    (o_reg_rvalid),
      .o_reg_rdata     (o_reg_rdata),
      .o_sessions      (sessions),
      .o_bucket_restart(bucket_restart),
      .i_tpl_rd_en     (tpl_rd_en),
      .i_tpl_rd_session(tpl_rd_session),
      .o_tpl_data      (tpl_data),
      .o_busy          (regs_busy)
  );

  // request builder
  logic build_busy;

  dfh_rcv_build u_build (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_sessions      (sessions),
      .i_now_us        (i_now_us),
      .i_long_stop     (i_long_stop),
      .i_bucket_restart(bucket_restart),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_requeue_valid (requeue_valid),
      .o_requeue       (requeue),
      .o_job_ack       (job_ack),
      .i_rec_valid     (rec_valid),
      .i_rec_want      (rec_want),
      .i_rec_restart   (rec_restart),
      .o_rec_rd_en     (rec_rd_en),
      .o_rec_rd_addr   (rec_rd_addr),
      .i_bounds        (bounds_rd),
      .i_info          (info_rd),
      .i_bounds_write  (bounds_wr_en),
      .i_info_write    (info_wr_en),
      .i_bounds_record (upd.record),
      .o_tpl_rd_en     (tpl_rd_en),
      .o_tpl_rd_session(tpl_rd_session),
      .i_tpl_data      (tpl_data),
      .o_req_tvalid    (o_req_tvalid),
      .i_req_tready    (i_req_tready),
      .o_req_tdata     (o_req_tdata),
      .o_req_tkeep     (o_req_tkeep),
      .o_req_tlast     (o_req_tlast),
      .o_req_tdest     (o_req_tdest),
      .o_busy          (build_busy)
  );

  // every piece of work that would change state without a request, so the clock can stop
  assign o_busy = regs_busy || intake_busy || wheel_busy || o_event_valid || job_valid ||
      build_busy;

`ifndef SYNTHESIS
  property p_event_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_event_valid && !i_event_ready) |=> o_event_valid && $stable(
        o_event
    );
  endproperty
  a_event_stable :
  assert property (p_event_stable);

  // one queue entry per record, so a requeue always finds room
  property p_requeue_room;
    @(posedge i_clk) disable iff (!i_rst_n) requeue_valid |-> job_push_ready &&
        (32'(job_count) < JOB_DEPTH);
  endproperty
  a_requeue_room :
  assert property (p_requeue_room);

  property p_event_queue;
    @(posedge i_clk) disable iff (!i_rst_n) o_event_valid == (event_count != '0);
  endproperty
  a_event_queue :
  assert property (p_event_queue);

  property p_event_is_timer;
    @(posedge i_clk) disable iff (!i_rst_n) o_event_valid |-> (o_event.kind == EVENT_TIMER) &&
        (o_event.arg[31:10] == '0);
  endproperty
  a_event_is_timer :
  assert property (p_event_is_timer);
`endif

endmodule
