module dfh_rcv_wheel
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
#(
    parameter  int RECORDS   = NUM_GAP_RECORDS,
    parameter  int SLOT_BITS = SLOT_W,
    parameter  int LAG_LIMIT = 8,
    localparam int REC_W     = $clog2(RECORDS),
    localparam int LINK_W    = REC_W + 1,
    localparam int PLACE_W   = 2 + SLOT_BITS
) (
    input logic i_clk,
    input logic i_rst_n,

    input session_cfg_t [NUM_SESSIONS-1:0] i_sessions,
    input logic         [      TICK_W-1:0] i_now_us,
    input logic                            i_step,

    // gap updates in pipeline order, one a cycle
    output logic                       o_hold_update,
    input  logic                       i_read,
    input  logic                       i_read_timer,
    input  logic       [GAP_REC_W-1:0] i_read_record,
    input  logic                       i_upd_valid,
    input  upd_entry_t                 i_upd,

    // expiries toward the event queue
    output logic       o_event_valid,
    input  logic       i_event_ready,
    output seq_event_t o_event,

    // request jobs, one queue entry per record at most
    output logic                 o_job_valid,
    input  logic                 i_job_ready,
    output logic     [REC_W-1:0] o_job,
    input  job_ack_t             i_job_ack,

    output logic [RECORDS-1:0] o_rec_valid,
    output logic [RECORDS-1:0] o_rec_want,
    output logic [RECORDS-1:0] o_rec_restart,

    output logic o_busy
);

  logic [TICK_W-1:0] wheel;

  // record rows, two copies written together
  logic row_wr_en;
  logic [REC_W-1:0] row_wr_addr;
  rec_row_t row_wr_data;
  logic timer_rd_en;
  logic [REC_W-1:0] timer_rd_addr;
  rec_timer_t timer_rd_data;
  logic row_rd_en;
  logic [REC_W-1:0] row_rd_addr;
  rec_row_t row_rd_data;

  dfh_ram_1r1w #(
      .DEPTH(RECORDS),
      .WIDTH($bits(rec_timer_t)),
      .LANES(1)
  ) u_timer_ram (
      .i_clk     (i_clk),
      .i_wr_en   (row_wr_en),
      .i_wr_addr (row_wr_addr),
      .i_wr_data (row_wr_data.timer),
      .i_wr_lanes(1'b1),
      .i_rd_en   (timer_rd_en),
      .i_rd_addr (timer_rd_addr),
      .o_rd_data (timer_rd_data)
  );

  dfh_ram_1r1w #(
      .DEPTH(RECORDS),
      .WIDTH($bits(rec_row_t)),
      .LANES(1)
  ) u_row_ram (
      .i_clk     (i_clk),
      .i_wr_en   (row_wr_en),
      .i_wr_addr (row_wr_addr),
      .i_wr_data (row_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (row_rd_en),
      .i_rd_addr (row_rd_addr),
      .o_rd_data (row_rd_data)
  );

  // list operation of an update or of the walker, never both
  logic op_valid;
  logic [REC_W-1:0] op_record;
  logic op_remove;
  logic op_insert;
  logic [PLACE_W-1:0] op_target;
  logic [RECORDS-1:0] armed;
  logic [PLACE_W-1:0] read_place;
  logic [LINK_W-1:0] read_head;
  logic [LINK_W-1:0] due_head;

  logic s1_insert;
  logic upd_list_valid;
  logic upd_list_remove;
  logic upd_list_insert;
  logic [PLACE_W-1:0] upd_list_target;
  logic [REC_W-1:0] upd_record;
  logic upd_open;
  logic upd_close;
  rec_row_t upd_row;
  logic upd_kick;
  logic upd_kick_restart;
  logic update_busy;

  logic walk_commit;
  // an expiry is told apart from a cascade only by the timer properties
  /* verilator lint_off UNUSEDSIGNAL */
  logic walk_expire;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REC_W-1:0] walk_record;
  logic walk_insert;
  logic [PLACE_W-1:0] walk_target;
  rec_row_t walk_row;
  // only the wheel properties read a hold for a cascade
  /* verilator lint_off UNUSEDSIGNAL */
  logic walk_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_expiring;
  logic walk_pending;
  logic walk_job_decided;
  logic walk_job_valid;
  logic walk_job_ready;
  logic walk_hold_update;
  logic walk_busy;

  assign op_valid = upd_list_valid || walk_commit;
  assign op_record = upd_list_valid ? upd_record : walk_record;
  assign op_remove = upd_list_valid ? upd_list_remove : 1'b1;
  assign op_insert = upd_list_valid ? upd_list_insert : walk_insert;
  assign op_target = upd_list_valid ? upd_list_target : walk_target;

  assign row_wr_en = upd_open || walk_commit;
  assign row_wr_addr = upd_open ? upd_record : walk_record;
  assign row_wr_data = upd_open ? upd_row : walk_row;

  dfh_rcv_wheel_lists #(
      .RECORDS  (RECORDS),
      .SLOT_BITS(SLOT_BITS)
  ) u_lists (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_op_valid  (op_valid),
      .i_op_record (op_record),
      .i_op_remove (op_remove),
      .i_op_insert (op_insert),
      .i_op_target (op_target),
      .i_read_place(read_place),
      .o_read_head (read_head),
      .o_due_head  (due_head),
      .o_armed     (armed)
  );

  // record flags
  logic [RECORDS-1:0] rec_valid_r;
  logic [RECORDS-1:0] rec_want_r;
  logic [RECORDS-1:0] rec_restart_r;
  logic [RECORDS-1:0] rec_pending_r;
  logic [REC_W:0] open_count_r;
  logic [REC_W-1:0] ack_record;

  assign ack_record = i_job_ack.record[REC_W-1:0];

  dfh_rcv_wheel_update #(
      .RECORDS  (RECORDS),
      .SLOT_BITS(SLOT_BITS)
  ) u_update (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_now_us       (i_now_us),
      .i_step         (i_step),
      .i_wheel        (wheel),
      .i_read         (i_read),
      .i_read_timer   (i_read_timer),
      .i_read_record  (i_read_record),
      .i_valid        (i_upd_valid),
      .i_entry        (i_upd),
      .o_timer_rd_en  (timer_rd_en),
      .o_timer_rd_addr(timer_rd_addr),
      .i_timer_rd_data(timer_rd_data),
      .i_row_wr_en    (row_wr_en),
      .i_row_wr_addr  (row_wr_addr),
      .i_row_wr_timer (row_wr_data.timer),
      .i_op_valid     (op_valid),
      .i_op_record    (op_record),
      .i_op_insert    (op_insert),
      .i_rec_valid    (rec_valid_r),
      .i_rec_want     (rec_want_r),
      .i_rec_restart  (rec_restart_r),
      .i_armed        (armed),
      .i_walk_expiring(walk_expiring),
      .i_walk_record  (walk_record),
      .o_s1_insert    (s1_insert),
      .o_list_valid   (upd_list_valid),
      .o_list_remove  (upd_list_remove),
      .o_list_insert  (upd_list_insert),
      .o_list_target  (upd_list_target),
      .o_record       (upd_record),
      .o_open         (upd_open),
      .o_close        (upd_close),
      .o_row          (upd_row),
      .o_kick         (upd_kick),
      .o_kick_restart (upd_kick_restart),
      .o_busy         (update_busy)
  );

  // the acknowledgement of this cycle counts, so a cleared record gets its job
  assign walk_pending = rec_pending_r[walk_record] &&
      !(i_job_ack.valid && i_job_ack.clear_pending && (ack_record == walk_record));

  dfh_rcv_wheel_walk #(
      .RECORDS  (RECORDS),
      .SLOT_BITS(SLOT_BITS),
      .LAG_LIMIT(LAG_LIMIT)
  ) u_walk (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_sessions   (i_sessions),
      .i_now_us     (i_now_us),
      .i_due_head   (due_head),
      .o_read_place (read_place),
      .i_read_head  (read_head),
      .i_any_armed  (armed != '0),
      .o_row_rd_en  (row_rd_en),
      .o_row_rd_addr(row_rd_addr),
      .i_row        (row_rd_data),
      .i_s1_insert  (s1_insert),
      .i_s2_insert  (upd_list_valid && upd_list_insert),
      .i_s2_list    (upd_list_valid),
      .i_s2_record  (upd_record),
      .i_s2_update  (update_busy),
      .o_commit     (walk_commit),
      .o_expire     (walk_expire),
      .o_record     (walk_record),
      .o_insert     (walk_insert),
      .o_target     (walk_target),
      .o_row        (walk_row),
      .o_held       (walk_held),
      .o_expiring   (walk_expiring),
      .i_pending    (walk_pending),
      .o_event_valid(o_event_valid),
      .i_event_ready(i_event_ready),
      .o_event      (o_event),
      .o_job_decided(walk_job_decided),
      .o_job_valid  (walk_job_valid),
      .i_job_ready  (walk_job_ready),
      .i_job_room   (i_job_ready),
      .o_hold_update(walk_hold_update),
      .o_wheel      (wheel),
      .o_busy       (walk_busy)
  );

  // Jobs of updates wait in a small queue ahead of the walker's, since stage 2 cannot stall. The
  // queue read is held while the entries already read could fill it, with one entry to spare.
  logic kick_pending;
  logic kick_push;
  logic kick_push_ready;
  logic kick_valid;
  logic [REC_W-1:0] kick_record;
  logic [$clog2(KICK_DEPTH+1)-1:0] kick_count;

  assign kick_pending = rec_pending_r[upd_record] &&
      !(i_job_ack.valid && i_job_ack.clear_pending && (ack_record == upd_record));
  assign kick_push = upd_kick && !kick_pending;

  dfh_fifo #(
      .WIDTH(REC_W),
      .DEPTH(KICK_DEPTH)
  ) u_kick_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(kick_push),
      .o_push_ready(kick_push_ready),
      .i_push_data (upd_record),
      .o_pop_valid (kick_valid),
      .i_pop_ready (i_job_ready),
      .o_pop_data  (kick_record),
      .o_count     (kick_count)
  );

  assign walk_job_ready = i_job_ready && !kick_valid;
  assign o_job_valid = kick_valid || walk_job_valid;
  assign o_job = kick_valid ? kick_record : walk_record;
  assign o_hold_update = walk_hold_update || (32'(kick_count) >= KICK_DEPTH - 3);

  // validity and job flags
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r <= '0;
      rec_want_r <= '0;
      rec_restart_r <= '0;
      rec_pending_r <= '0;
      open_count_r <= '0;
    end else begin
      if (i_job_ack.valid) begin
        if (i_job_ack.clear_pending) rec_pending_r[ack_record] <= 1'b0;
        if (i_job_ack.clear_want) rec_want_r[ack_record] <= 1'b0;
        if (i_job_ack.clear_restart) rec_restart_r[ack_record] <= 1'b0;
      end
      if (walk_job_decided) begin
        rec_want_r[walk_record] <= 1'b1;
        rec_restart_r[walk_record] <= 1'b1;
        if (o_job_valid) rec_pending_r[walk_record] <= 1'b1;
      end
      if (upd_open) begin
        rec_valid_r[upd_record] <= 1'b1;
        rec_want_r[upd_record] <= 1'b0;
        rec_restart_r[upd_record] <= 1'b0;
        open_count_r <= open_count_r + 1'b1;
      end else if (upd_close) begin
        rec_valid_r[upd_record] <= 1'b0;
        rec_want_r[upd_record] <= 1'b0;
        open_count_r <= open_count_r - 1'b1;
      end
      // after the open, which clears the flags of a split's new record
      if (upd_kick) begin
        rec_want_r[upd_record] <= 1'b1;
        if (upd_kick_restart) rec_restart_r[upd_record] <= 1'b1;
        if (kick_push) rec_pending_r[upd_record] <= 1'b1;
      end
    end
  end

  assign o_rec_valid = rec_valid_r;
  assign o_rec_want = rec_want_r;
  assign o_rec_restart = rec_restart_r;
  assign o_busy = update_busy || walk_busy || kick_valid || (open_count_r != '0);

`ifndef SYNTHESIS
  // rows as written, to check what the rams return
  rec_row_t shadow_r[RECORDS];

  always_ff @(posedge i_clk) begin
    if (row_wr_en) shadow_r[row_wr_addr] <= row_wr_data;
  end

  property p_one_writer;
    @(posedge i_clk) disable iff (!i_rst_n) !(upd_open && walk_commit) && !(upd_list_valid &&
        walk_commit);
  endproperty
  a_one_writer :
  assert property (p_one_writer);

  property p_open_free;
    @(posedge i_clk) disable iff (!i_rst_n) upd_open |-> !rec_valid_r[upd_record];
  endproperty
  a_open_free :
  assert property (p_open_free);

  property p_split_parent;
    @(posedge i_clk) disable iff (!i_rst_n) u_update.s2_split |-> rec_valid_r[u_update.s2_parent_r];
  endproperty
  a_split_parent :
  assert property (p_split_parent);

  property p_close_open_record;
    @(posedge i_clk) disable iff (!i_rst_n)
        (u_update.s2_valid_r && (u_update.s2_op_r == GUPD_CLOSE)) |-> rec_valid_r[upd_record];
  endproperty
  a_close_open_record :
  assert property (p_close_open_record);

  // forwarding of the parent's timers and the walker's read at its pick
  property p_parent_current;
    @(posedge i_clk) disable iff (!i_rst_n)
        u_update.s2_split |-> (u_update.s2_timer_r == shadow_r[u_update.s2_parent_r].timer);
  endproperty
  a_parent_current :
  assert property (p_parent_current);

  logic row_read_r;
  logic [REC_W-1:0] row_read_addr_r;
  always_ff @(posedge i_clk) begin
    row_read_r <= row_rd_en;
    row_read_addr_r <= row_rd_addr;
  end

  property p_walk_row_current;
    @(posedge i_clk) disable iff (!i_rst_n)
        row_read_r |-> (row_rd_data == shadow_r[row_read_addr_r]);
  endproperty
  a_walk_row_current :
  assert property (p_walk_row_current);

  property p_commit_listed;
    @(posedge i_clk) disable iff (!i_rst_n) walk_commit |-> armed[walk_record] &&
        rec_valid_r[walk_record];
  endproperty
  a_commit_listed :
  assert property (p_commit_listed);

  // an open gap has one wheel entry until its bound expiry, given within the lag limit
  logic entry_wrong;
  logic bound_overdue;
  always_comb begin
    entry_wrong   = 1'b0;
    bound_overdue = 1'b0;
    for (int record = 0; record < RECORDS; record++) begin
      if (armed[record]) begin
        if (!rec_valid_r[record]) entry_wrong = 1'b1;
        if (tick_diff(i_now_us, shadow_r[record].timer.bound) > LAG_LIMIT) bound_overdue = 1'b1;
      end else if (rec_valid_r[record] && (shadow_r[record].timer.phase != PHASE_DONE)) begin
        entry_wrong = 1'b1;
      end
    end
  end

  property p_one_entry;
    @(posedge i_clk) disable iff (!i_rst_n) !entry_wrong;
  endproperty
  a_one_entry :
  assert property (p_one_entry);

  property p_bound_met;
    @(posedge i_clk) disable iff (!i_rst_n || u_walk.event_wait_r) !bound_overdue;
  endproperty
  a_bound_met :
  assert property (p_bound_met);

  // the hold leaves room for every kick of the entries already read
  property p_kick_room;
    @(posedge i_clk) disable iff (!i_rst_n) kick_push |-> kick_push_ready;
  endproperty
  a_kick_room :
  assert property (p_kick_room);

  property p_kick_margin;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(kick_count) < KICK_DEPTH;
  endproperty
  a_kick_margin :
  assert property (p_kick_margin);

  // a kick and a walker decision never meet, so a record gets one job entry
  property p_kick_alone;
    @(posedge i_clk) disable iff (!i_rst_n) !(upd_kick && walk_job_decided);
  endproperty
  a_kick_alone :
  assert property (p_kick_alone);

  property p_open_count;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(open_count_r) == $countones(
        rec_valid_r
    );
  endproperty
  a_open_count :
  assert property (p_open_count);
`endif

endmodule
