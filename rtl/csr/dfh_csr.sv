module dfh_csr
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,
    input logic i_gating,

    // axi4-lite slave
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [           2:0] i_csr_awprot,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [           2:0] i_csr_arprot,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [CSR_DATA_W-1:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,

    // initialization walks of the other units, and the block's result
    input  logic i_units_init_done,
    output logic o_init_done,

    // lookup engine
    output logic              o_lkp_cmd_valid,
    input  logic              i_lkp_cmd_ready,
    output lkp_cmd_t          o_lkp_cmd,
    input  logic              i_lkp_reply_valid,
    input  lkp_reply_t        i_lkp_reply,
    input  logic       [11:0] i_lkp_entries,

    // channel and descriptor tables in dfh_hdr
    output logic                 o_tbl_valid,
    input  logic                 i_tbl_ready,
    output logic                 o_tbl_write,
    output logic                 o_tbl_desc,
    output logic [CHANNEL_W-1:0] o_tbl_index,
    output logic [          2:0] o_tbl_word,
    output logic [         31:0] o_tbl_wdata,
    input  logic                 i_tbl_rvalid,
    input  logic [         31:0] i_tbl_rdata,

    // recovery sessions and templates in dfh_rcv, byte offset from 0x03000
    output logic        o_rcv_reg_valid,
    input  logic        i_rcv_reg_ready,
    output logic        o_rcv_reg_write,
    output logic [12:0] o_rcv_reg_addr,
    output logic [31:0] o_rcv_reg_wdata,
    input  logic        i_rcv_reg_rvalid,
    input  logic [31:0] i_rcv_reg_rdata,

    // channel pipeline events and their answers
    output logic                         o_event_valid,
    input  logic                         i_event_ready,
    output seq_event_t                   o_event,
    input  logic                         i_status_valid,
    input  chan_status_t                 i_status,
    input  logic                         i_quiesced_valid,
    input  logic         [CHANNEL_W-1:0] i_quiesced_channel,
    input  logic                         i_halt_valid,
    input  logic         [CHANNEL_W-1:0] i_halt_channel,

    // counters
    input logic                                              i_cnt_valid,
    input cnt_event_t                                        i_cnt,
    input logic       [NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] i_port_cnt_inc,

    // counter corrections from dfh_out
    input  logic     i_fix_valid,
    input  cnt_fix_t i_fix,
    output logic     o_fix_room,
    input  logic     i_fix_busy,

    // settings and status of other units
    output logic         [NUM_CLASSES-1:0][7:0] o_class_share,
    output ring_cfg_t    [  NUM_RINGS-1:0]      o_ring_cfg,
    output logic         [  NUM_RINGS-1:0]      o_ring_irq_ack,
    input  ring_status_t [  NUM_RINGS-1:0]      i_ring_status,
    input  logic                                i_dma_error,

    output logic [NUM_IRQ-1:0] o_irq,

    // gap path and power manager
    output logic [  WATERMARK_W-1:0] o_watermark,
    input  logic [      GAP_REC_W:0] i_free_records,
    output logic [PMU_CONTROL_W-1:0] o_pmu_control,
    output logic [   PMU_IDLE_W-1:0] o_pmu_idle,
    input  logic [   CSR_DATA_W-1:0] i_pmu_status,

    // register file clocked, so any output of it may change at the next edge
    output logic o_regs_active
);

  import dfh_csr_pkg::*;

  localparam int COUNTER_INDEX_W = $clog2(NUM_CHANNEL_COUNTERS);
  localparam int TABLE_WORD_W = $bits(o_tbl_word);
  localparam int TABLE_FIELD_W = 1 + CHANNEL_W + TABLE_WORD_W;
  localparam int RCV_ADDR_W = $bits(o_rcv_reg_addr);
  localparam int FIX_COUNT_W = $clog2(FIX_DEPTH + 1);

  // front stage
  logic                            aw_held_r;
  logic        [   CSR_ADDR_W-1:0] aw_addr_r;
  logic                            w_held_r;
  logic        [   CSR_DATA_W-1:0] w_data_r;
  logic        [              3:0] w_strb_r;
  logic                            ar_held_r;
  logic        [   CSR_ADDR_W-1:0] ar_addr_r;
  logic                            bvalid;
  logic                            rvalid;
  logic                            front_clk;

  // clock gates
  logic                            regs_clk_en;
  logic                            count_clk_en;
  logic                            port_count_clk_en;
  logic                            regs_clk;
  logic                            count_clk;
  logic                            port_count_clk;
  logic                            engine_busy;
  logic                            global_busy;
  logic                            rings_busy;
  logic                            tbl_busy;
  logic                            rcv_busy;
  logic                            count_busy;
  logic                            port_count_busy;

  // engine and register blocks
  access_t                         wr_access;
  access_t                         rd_access;
  logic                            global_write;
  logic                            global_write_busy;
  logic                            global_read_take;
  logic        [   CSR_DATA_W-1:0] global_rdata;
  logic                            ring_write;
  logic        [   CSR_DATA_W-1:0] ring_rdata;
  logic        [   CSR_DATA_W-1:0] port_cnt_rdata;
  logic                            global_irq;

  // bridges
  logic                            tbl_read_request;
  logic                            tbl_write_request;
  logic                            tbl_write_done;
  logic                            tbl_read_done;
  logic        [TABLE_FIELD_W-1:0] tbl_read_fields;
  logic        [TABLE_FIELD_W-1:0] tbl_write_fields;
  logic        [TABLE_FIELD_W-1:0] tbl_fields;
  logic                            rcv_read_request;
  logic                            rcv_write_request;
  logic                            rcv_write_done;
  logic                            rcv_read_done;
  logic        [   RCV_ADDR_W-1:0] rcv_read_addr;
  logic        [   RCV_ADDR_W-1:0] rcv_write_addr;

  // events and counters
  logic                            ch_event_valid;
  seq_event_t                      ch_event;
  logic                            ch_event_sent;
  logic                            counter_read_valid;
  logic                            counter_read_ready;
  logic                            counter_read_done;
  logic        [ 2*CSR_DATA_W-1:0] counter_read_value;
  logic                            fix_in_valid_r;
  cnt_fix_t                        fix_in_r;
  cnt_event_t                      fix_push;
  logic                            fix_ready;
  logic                            fix_valid;
  cnt_event_t                      fix_head;
  logic                            fix_take;
  logic        [  FIX_COUNT_W-1:0] fix_count;
  logic        [  FIX_COUNT_W-1:0] fix_count_nxt;
  logic                            fix_room_r;
  logic                            fix_busy_r;
  logic                            fix_idle;
  logic                            cnt_valid;
  cnt_event_t                      cnt;

  logic                            walk_done;
  logic                            init_done;
  logic                            unused_fields;

  assign init_done = walk_done && i_units_init_done;
  assign o_init_done = init_done;

  // nothing is accepted while reset is asserted
  assign o_csr_awready = i_rst_n && !aw_held_r;
  assign o_csr_wready = i_rst_n && !w_held_r;
  assign o_csr_arready = i_rst_n && !ar_held_r;
  assign o_csr_bvalid = bvalid;
  assign o_csr_rvalid = rvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      ar_held_r <= 1'b0;
    end else begin
      if (i_csr_awvalid && o_csr_awready) begin
        aw_held_r <= 1'b1;
      end else if (bvalid && i_csr_bready) begin
        aw_held_r <= 1'b0;
      end
      if (i_csr_wvalid && o_csr_wready) begin
        w_held_r <= 1'b1;
      end else if (bvalid && i_csr_bready) begin
        w_held_r <= 1'b0;
      end
      if (i_csr_arvalid && o_csr_arready) begin
        ar_held_r <= 1'b1;
      end else if (rvalid && i_csr_rready) begin
        ar_held_r <= 1'b0;
      end
    end
  end

  // the holding registers load only on a handshake, so they see an edge only with a valid
  dfh_clk_gate u_front_gate (
      .i_clk      (i_clk),
      .i_enable   (i_csr_awvalid || i_csr_wvalid || i_csr_arvalid),
      .i_test_mode(i_test_mode),
      .o_clk      (front_clk)
  );

  always_ff @(posedge front_clk) begin
    if (i_csr_awvalid && o_csr_awready) begin
      aw_addr_r <= i_csr_awaddr;
    end
    if (i_csr_wvalid && o_csr_wready) begin
      w_data_r <= i_csr_wdata;
      w_strb_r <= i_csr_wstrb;
    end
    if (i_csr_arvalid && o_csr_arready) begin
      ar_addr_r <= i_csr_araddr;
    end
  end

  // The register file runs while an access is held, while a command, bridge request or event is
  // in flight, and in the cycle of an event input. The counters run for their own events and slots.
  assign regs_clk_en = aw_held_r || w_held_r || ar_held_r || engine_busy || global_busy ||
      rings_busy || tbl_busy || rcv_busy || i_dma_error || i_halt_valid || !i_gating || !i_rst_n;
  assign count_clk_en = i_cnt_valid || i_fix_valid || fix_in_valid_r || fix_valid ||
      counter_read_valid || count_busy || !i_gating || !i_rst_n;
  assign port_count_clk_en = (i_port_cnt_inc != '0) || port_count_busy || !i_gating || !i_rst_n;

  assign o_regs_active = regs_clk_en;

  dfh_clk_gate u_regs_gate (
      .i_clk      (i_clk),
      .i_enable   (regs_clk_en),
      .i_test_mode(i_test_mode),
      .o_clk      (regs_clk)
  );

  dfh_clk_gate u_count_gate (
      .i_clk      (i_clk),
      .i_enable   (count_clk_en),
      .i_test_mode(i_test_mode),
      .o_clk      (count_clk)
  );

  dfh_clk_gate u_port_count_gate (
      .i_clk      (i_clk),
      .i_enable   (port_count_clk_en),
      .i_test_mode(i_test_mode),
      .o_clk      (port_count_clk)
  );

  // read and write engines
  dfh_csr_engine u_engine (
      .i_clk               (regs_clk),
      .i_rst_n             (i_rst_n),
      .i_init_done         (init_done),
      .i_aw_held           (aw_held_r),
      .i_aw_addr           (aw_addr_r),
      .i_w_held            (w_held_r),
      .i_w_strb            (w_strb_r),
      .i_ar_held           (ar_held_r),
      .i_ar_addr           (ar_addr_r),
      .i_bready            (i_csr_bready),
      .i_rready            (i_csr_rready),
      .o_bvalid            (bvalid),
      .o_bresp             (o_csr_bresp),
      .o_rvalid            (rvalid),
      .o_rdata             (o_csr_rdata),
      .o_rresp             (o_csr_rresp),
      .o_wr_access         (wr_access),
      .o_rd_access         (rd_access),
      .o_global_write      (global_write),
      .i_global_write_busy (global_write_busy),
      .o_global_read_take  (global_read_take),
      .i_global_rdata      (global_rdata),
      .o_ring_write        (ring_write),
      .i_ring_rdata        (ring_rdata),
      .i_port_cnt_rdata    (port_cnt_rdata),
      .o_tbl_read_request  (tbl_read_request),
      .o_tbl_write_request (tbl_write_request),
      .i_tbl_write_done    (tbl_write_done),
      .i_tbl_read_done     (tbl_read_done),
      .i_tbl_rdata         (i_tbl_rdata),
      .o_rcv_read_request  (rcv_read_request),
      .o_rcv_write_request (rcv_write_request),
      .i_rcv_write_done    (rcv_write_done),
      .i_rcv_read_done     (rcv_read_done),
      .i_rcv_rdata         (i_rcv_reg_rdata),
      .o_event_valid       (o_event_valid),
      .i_event_ready       (i_event_ready),
      .o_event             (o_event),
      .i_ch_event_valid    (ch_event_valid),
      .i_ch_event          (ch_event),
      .o_ch_event_sent     (ch_event_sent),
      .i_status_valid      (i_status_valid),
      .i_status            (i_status),
      .o_counter_read_valid(counter_read_valid),
      .i_counter_read_ready(counter_read_ready),
      .i_counter_read_done (counter_read_done),
      .i_counter_read_value(counter_read_value),
      .o_busy              (engine_busy)
  );

  // table port of dfh_hdr
  assign tbl_read_fields = {
    (rd_access.region == REGION_DESCRIPTOR), rd_access.index, rd_access.word[TABLE_WORD_W-1:0]
  };
  assign tbl_write_fields = {
    (wr_access.region == REGION_DESCRIPTOR), wr_access.index, wr_access.word[TABLE_WORD_W-1:0]
  };

  dfh_csr_bridge #(
      .FIELD_W(TABLE_FIELD_W)
  ) u_tbl_bridge (
      .i_clk          (regs_clk),
      .i_rst_n        (i_rst_n),
      .i_read_request (tbl_read_request),
      .i_read_fields  (tbl_read_fields),
      .i_write_request(tbl_write_request),
      .i_write_fields (tbl_write_fields),
      .i_write_data   (w_data_r),
      .o_write_done   (tbl_write_done),
      .o_read_done    (tbl_read_done),
      .o_valid        (o_tbl_valid),
      .i_ready        (i_tbl_ready),
      .o_write        (o_tbl_write),
      .o_fields       (tbl_fields),
      .o_wdata        (o_tbl_wdata),
      .i_rvalid       (i_tbl_rvalid),
      .o_busy         (tbl_busy)
  );

  assign {o_tbl_desc, o_tbl_index, o_tbl_word} = tbl_fields;

  // register window of dfh_rcv, byte offset from the session block
  assign rcv_read_addr = RCV_ADDR_W'({ar_addr_r[CSR_ADDR_W-1:2], 2'b00} - BASE_SESSIONS);
  assign rcv_write_addr = RCV_ADDR_W'({aw_addr_r[CSR_ADDR_W-1:2], 2'b00} - BASE_SESSIONS);

  dfh_csr_bridge #(
      .FIELD_W(RCV_ADDR_W)
  ) u_rcv_bridge (
      .i_clk          (regs_clk),
      .i_rst_n        (i_rst_n),
      .i_read_request (rcv_read_request),
      .i_read_fields  (rcv_read_addr),
      .i_write_request(rcv_write_request),
      .i_write_fields (rcv_write_addr),
      .i_write_data   (w_data_r),
      .o_write_done   (rcv_write_done),
      .o_read_done    (rcv_read_done),
      .o_valid        (o_rcv_reg_valid),
      .i_ready        (i_rcv_reg_ready),
      .o_write        (o_rcv_reg_write),
      .o_fields       (o_rcv_reg_addr),
      .o_wdata        (o_rcv_reg_wdata),
      .i_rvalid       (i_rcv_reg_rvalid),
      .o_busy         (rcv_busy)
  );

  // register blocks
  dfh_csr_global u_global (
      .i_clk             (regs_clk),
      .i_rst_n           (i_rst_n),
      .i_watch_clk       (i_clk),
      .i_write           (global_write),
      .i_write_reg       (wr_access.global_reg),
      .i_write_data      (w_data_r),
      .o_write_busy      (global_write_busy),
      .i_read_reg        (rd_access.global_reg),
      .i_read_take       (global_read_take),
      .o_read_data       (global_rdata),
      .i_init_done       (init_done),
      .o_lkp_cmd_valid   (o_lkp_cmd_valid),
      .i_lkp_cmd_ready   (i_lkp_cmd_ready),
      .o_lkp_cmd         (o_lkp_cmd),
      .i_lkp_reply_valid (i_lkp_reply_valid),
      .i_lkp_reply       (i_lkp_reply),
      .i_lkp_entries     (i_lkp_entries),
      .o_ch_event_valid  (ch_event_valid),
      .o_ch_event        (ch_event),
      .i_ch_event_sent   (ch_event_sent),
      .i_quiesced_valid  (i_quiesced_valid),
      .i_quiesced_channel(i_quiesced_channel),
      .i_fix_idle        (fix_idle),
      .i_halt_valid      (i_halt_valid),
      .i_halt_channel    (i_halt_channel),
      .i_dma_error       (i_dma_error),
      .o_class_share     (o_class_share),
      .o_irq             (global_irq),
      .o_watermark       (o_watermark),
      .i_free_records    (i_free_records),
      .o_pmu_control     (o_pmu_control),
      .o_pmu_idle        (o_pmu_idle),
      .i_pmu_status      (i_pmu_status),
      .o_busy            (global_busy)
  );

  dfh_csr_rings u_rings (
      .i_clk         (regs_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (ring_write),
      .i_write_ring  (wr_access.index[RING_W-1:0]),
      .i_write_word  (wr_access.word),
      .i_write_data  (w_data_r),
      .i_read_ring   (rd_access.index[RING_W-1:0]),
      .i_read_word   (rd_access.word),
      .o_read_data   (ring_rdata),
      .o_ring_cfg    (o_ring_cfg),
      .o_ring_irq_ack(o_ring_irq_ack),
      .i_ring_status (i_ring_status),
      .o_busy        (rings_busy)
  );

  dfh_csr_port_cnt u_port_cnt (
      .i_clk         (port_count_clk),
      .i_read_clk    (regs_clk),
      .i_rst_n       (i_rst_n),
      .i_inc         (i_port_cnt_inc),
      .i_read_port   (rd_access.index[PORT_W-1:0]),
      .i_read_counter(rd_access.word),
      .o_read_value  (port_cnt_rdata),
      .o_busy        (port_count_busy)
  );

  // corrections, registered where they arrive and taken out as negative counts
  always_ff @(posedge count_clk) begin
    if (!i_rst_n) begin
      fix_in_valid_r <= 1'b0;
    end else begin
      fix_in_valid_r <= i_fix_valid;
    end
  end

  always_ff @(posedge count_clk) begin
    if (i_fix_valid) begin
      fix_in_r <= i_fix;
    end
  end

  always_comb begin
    fix_push = '0;
    fix_push.channel = fix_in_r.channel;
    fix_push.recovered = -RECOVERED_CHANGE_W'(fix_in_r.recovered);
    fix_push.lost = -fix_in_r.lost;
  end

  dfh_fifo #(
      .WIDTH($bits(cnt_event_t)),
      .DEPTH(FIX_DEPTH)
  ) u_fix_fifo (
      .i_clk       (count_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(fix_in_valid_r),
      .o_push_ready(fix_ready),
      .i_push_data (fix_push),
      .o_pop_valid (fix_valid),
      .i_pop_ready (fix_take),
      .o_pop_data  (fix_head),
      .o_count     (fix_count)
  );

  assign fix_count_nxt = fix_count + FIX_COUNT_W'(fix_in_valid_r) - FIX_COUNT_W'(fix_take);

  always_ff @(posedge count_clk) begin
    if (!i_rst_n) begin
      fix_room_r <= 1'b1;
    end else begin
      fix_room_r <= (fix_count_nxt <= FIX_COUNT_W'(FIX_DEPTH - FIX_SLACK));
    end
  end

  assign o_fix_room = fix_room_r;

  // A quiesce is done only once no correction of any channel is on its way to the rows. The busy
  // flag of dfh_out is registered on the register file clock, which runs while a command is in
  // flight, because the counter clock need not run for it.
  always_ff @(posedge regs_clk) begin
    if (!i_rst_n) begin
      fix_busy_r <= 1'b0;
    end else begin
      fix_busy_r <= i_fix_busy;
    end
  end

  assign fix_idle = !fix_busy_r && !fix_in_valid_r && !fix_valid;

  // the channel pipeline keeps its slot, a correction takes the next free one
  assign fix_take = fix_valid && walk_done && !i_cnt_valid;
  assign cnt_valid = i_cnt_valid || fix_take;
  assign cnt = i_cnt_valid ? i_cnt : fix_head;

  dfh_csr_chan_cnt u_chan_cnt (
      .i_clk                   (count_clk),
      .i_rst_n                 (i_rst_n),
      .i_cnt_valid             (cnt_valid),
      .i_cnt                   (cnt),
      .i_read_valid            (counter_read_valid),
      .o_read_ready            (counter_read_ready),
      .i_read_channel          (rd_access.index),
      .i_read_counter          (rd_access.word[COUNTER_INDEX_W:1]),
      .o_read_done             (counter_read_done),
      .o_read_value            (counter_read_value),
      .o_walk_done             (walk_done),
      .o_busy                  (count_busy)
  );

  // protection bits are ignored, and the engine alone uses the access flags
  assign unused_fields = ^{
    i_csr_awprot, i_csr_arprot, wr_access.read_only, wr_access.held, rd_access.read_only, rd_access.held
  };

  // interrupts, from the ring status and a register that holds while its clock is stopped
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      o_irq[ring] = i_ring_status[ring].irq;
    end
    o_irq[NUM_RINGS] = global_irq;
  end

`ifndef SYNTHESIS
  property p_no_table_access_before_init;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_valid |-> init_done;
  endproperty
  a_no_table_access_before_init :
  assert property (p_no_table_access_before_init);

  // answers and events from other units arrive while the logic that takes them is clocked
  property p_answers_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) (i_status_valid || i_lkp_reply_valid || i_tbl_rvalid ||
        i_rcv_reg_rvalid || i_halt_valid || i_dma_error) |-> regs_clk_en;
  endproperty
  a_answers_clocked :
  assert property (p_answers_clocked);

  property p_counts_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) (i_cnt_valid || i_fix_valid) |-> count_clk_en;
  endproperty
  a_counts_clocked :
  assert property (p_counts_clocked);

  // no correction arrives, waits or moves while the counter clock is stopped
  property p_fixes_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) !count_clk_en |-> !i_fix_valid && !fix_in_valid_r
        && !fix_valid;
  endproperty
  a_fixes_clocked :
  assert property (p_fixes_clocked);

  // dfh_out flags every correction from the cycle after its selection until it is sent
  property p_fix_announced;
    @(posedge i_clk) disable iff (!i_rst_n) i_fix_valid |-> i_fix_busy;
  endproperty
  a_fix_announced :
  assert property (p_fix_announced);

  // dfh_out holds its corrections back while the room is low, so the fifo never overflows
  property p_fix_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) fix_in_valid_r |-> fix_ready;
  endproperty
  a_fix_fifo_room :
  assert property (p_fix_fifo_room);

  property p_port_counts_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) (i_port_cnt_inc != '0) |-> port_count_clk_en;
  endproperty
  a_port_counts_clocked :
  assert property (p_port_counts_clocked);
`endif

endmodule
