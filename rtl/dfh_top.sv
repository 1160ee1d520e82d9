module dfh_top
  import dfh_pkg::*;
  import dfh_pmu_pkg::*;
  import dfh_rcv_pkg::TICK_W;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    input logic [TIME_W-1:0] i_ptp_time_ns,

    // mac receive, one stream per port
    input logic [NUM_PORTS-1:0]                 i_rx_tvalid,
    input logic [NUM_PORTS-1:0][MAC_DATA_W-1:0] i_rx_tdata,
    input logic [NUM_PORTS-1:0][MAC_KEEP_W-1:0] i_rx_tkeep,
    input logic [NUM_PORTS-1:0]                 i_rx_tlast,
    input logic [NUM_PORTS-1:0]                 i_rx_tuser,

    // message stream
    output logic                  o_out_tvalid,
    input  logic                  i_out_tready,
    output logic [OUT_DATA_W-1:0] o_out_tdata,
    output logic [OUT_KEEP_W-1:0] o_out_tkeep,
    output logic                  o_out_tlast,

    // request frames
    output logic                  o_req_tvalid,
    input  logic                  i_req_tready,
    output logic [REQ_DATA_W-1:0] o_req_tdata,
    output logic [REQ_KEEP_W-1:0] o_req_tkeep,
    output logic                  o_req_tlast,
    output logic [    PORT_W-1:0] o_req_tdest,

    // host memory, axi4 write master
    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,

    // registers, axi4-lite slave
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

    output logic [NUM_IRQ-1:0] o_irq
);

  // unit interconnect
  logic                                                    init_done;
  logic                                                    lkp_init_done;
  logic                                                    hdr_init_done;
  logic                                                    seq_init_done;
  logic                                                    gap_init_done;
  logic                                                    buf_init_done;
  logic                                                    rcv_init_done;
  logic                                                    units_init_done;

  logic           [  NUM_PORTS-1:0]                        sum_valid;
  logic           [  NUM_PORTS-1:0]                        sum_ready;
  pkt_summary_t   [  NUM_PORTS-1:0]                        sum;
  logic           [  NUM_PORTS-1:0]                        dec_valid;
  logic           [  NUM_PORTS-1:0]                        dlv_valid;
  logic           [  NUM_PORTS-1:0]                        dlv_ready;
  logic           [  NUM_PORTS-1:0][            TAG_W-1:0] dlv_tag;
  logic           [  NUM_PORTS-1:0][            ROW_W-1:0] dlv_data;
  logic           [  NUM_PORTS-1:0]                        dlv_last;
  logic           [  NUM_PORTS-1:0]                        hold_valid;
  logic           [  NUM_PORTS-1:0]                        hold_ready;
  logic           [  NUM_PORTS-1:0][            TAG_W-1:0] hold_tag;
  logic           [  NUM_PORTS-1:0][            ROW_W-1:0] hold_data;
  logic           [  NUM_PORTS-1:0]                        hold_last;
  logic           [  NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] port_cnt_inc;

  logic                                                    res_valid;
  lkp_result_t                                             res;
  logic                                                    lkp_cmd_valid;
  logic                                                    lkp_cmd_ready;
  lkp_cmd_t                                                lkp_cmd;
  logic                                                    lkp_reply_valid;
  lkp_reply_t                                              lkp_reply;
  logic           [           11:0]                        lkp_entries;

  logic                                                    tbl_valid;
  logic                                                    tbl_ready;
  logic                                                    tbl_write;
  logic                                                    tbl_desc;
  logic           [  CHANNEL_W-1:0]                        tbl_index;
  logic           [            2:0]                        tbl_word;
  logic           [           31:0]                        tbl_wdata;
  logic                                                    tbl_rvalid;
  logic           [           31:0]                        tbl_rdata;

  logic                                                    pkt_valid;
  seq_pkt_t                                                pkt;
  logic                                                    seq_dec_valid;
  port_decision_t                                          seq_dec;
  logic                                                    seq_dlv_valid;
  dlv_entry_t                                              seq_dlv;
  logic                                                    dlv_stall;
  logic                                                    out_stall;
  logic                                                    gap_stall;
  logic                                                    rcv_stall;
  logic                                                    csr_event_valid;
  logic                                                    csr_event_ready;
  seq_event_t                                              csr_event;
  logic                                                    rcv_event_valid;
  logic                                                    rcv_event_ready;
  logic                                                    hdr_rcv_event_ready;
  logic                                                    hdr_clocked;
  seq_event_t                                              rcv_event;

  // gap path
  logic           [           13:0]                        watermark;
  logic                                                    cell_valid;
  logic           [     CELL_W-1:0]                        offer_cell;
  logic                                                    cell_take;
  logic                                                    rec_valid;
  logic           [  GAP_REC_W-1:0]                        rec;
  logic           [      TAG_W-1:0]                        rec_tag;
  logic                                                    rec_take;
  logic                                                    ctrl_valid;
  logic           [     CTRL_W-1:0]                        ctrl;
  logic                                                    ctrl_take;
  logic                                                    ctrl_second_valid;
  logic           [     CTRL_W-1:0]                        ctrl_second;
  logic                                                    ctrl_second_take;
  logic                                                    gap_rd_valid;
  logic           [  CHANNEL_W-1:0]                        gap_rd_channel;
  logic           [   APPEND_W-1:0]                        pop_count;
  logic           [CELL_COUNT_W-1:0]                       freed_cells;
  logic           [CELL_COUNT_W-1:0]                       freed_total;
  logic                                                    pop_valid;
  logic           [  CHANNEL_W-1:0]                        pop_channel;
  logic                                                    gap_cmd_valid;
  gap_cmd_t                                                gap_cmd;
  logic                                                    hold_entry_valid;
  hold_entry_t                                             hold_entry;
  logic           [GAP_UPDATES-1:0]                        gap_upd_valid;
  gap_update_t    [GAP_UPDATES-1:0]                        gap_upd;
  logic           [     CELL_W-1:0]                        written_cell;
  logic                                                    written;
  logic                                                    deq_valid;
  logic                                                    deq_ready;
  logic           [     CELL_W-1:0]                        deq_cell;
  logic                                                    deq_discard;
  logic                                                    rel_valid;
  rel_entry_t                                              rel;
  logic           [NUM_CLASSES-1:0]                        rel_room;
  logic           [NUM_CHANNELS-1:0]                       direct_busy;
  logic                                                    relrow_valid;
  logic                                                    relrow_ready;
  logic           [     CELL_W-1:0]                        relrow_cell;
  item_header_t                                            relrow_header;
  logic           [      ROW_W-1:0]                        relrow_data;
  logic                                                    relrow_last;
  logic                                                    free_valid;
  cell_free_t                                              cell_free;
  logic           [  GAP_REC_W:0]                          free_records;
  logic           [   TICK_W-1:0]                          rcv_now_us;
  logic                                                    rcv_step;
  logic                                                    rcv_long_stop;
  logic                                                    rcv_busy;
  logic           [  NUM_BANKS-1:0]                        bank_sleep;
  logic           [  NUM_BANKS-1:0][CELL_W-BANK_W:0]       bank_cells;
  logic           [  NUM_BANKS-1:0]                        bank_wake_req;
  logic           [  NUM_BANKS-1:0]                        bank_sleep_r;
  logic                                                    bank_slept;
  logic                                                    bank_slept_r;

  // power manager
  logic           [  NUM_PORTS-1:0]                        port_wake;
  logic           [  NUM_PORTS-1:0]                        port_busy;
  logic           [  NUM_PORTS-1:0]                        port_clk_en;
  logic           [  NUM_PORTS-1:0]                        port_recent;
  logic           [  NUM_UNITS-1:0]                        unit_wake;
  logic           [  NUM_UNITS-1:0]                        unit_req;
  logic           [  NUM_UNITS-1:0]                        unit_busy;
  logic           [  NUM_UNITS-1:0]                        unit_clk_en;
  logic           [  NUM_UNITS-1:0]                        unit_recent;
  logic                                                    regs_active;
  logic                                                    gap_busy;
  logic                                                    buf_busy;
  logic                                                    dma_busy;
  logic                                                    group_gating;
  logic           [ NUM_GROUPS-1:0]                        gap_group_clk_en;
  logic           [ NUM_GROUPS-1:0]                        out_group_clk_en;
  logic           [ NUM_GROUPS-1:0]                        group_clk_en;
  logic           [PMU_CONTROL_W-1:0]                      pmu_control;
  logic           [ PMU_IDLE_W-1:0]                        pmu_idle;
  pmu_status_t                                             pmu_status;
  logic                                                    lkp_cmd_pending_r;
  logic           [            1:0]                        rec_take_r;
  logic                                                    lkp_clk;
  logic                                                    hdr_clk;
  logic                                                    seq_clk;
  logic                                                    gap_clk;
  logic                                                    buf_clk;
  logic                                                    rcv_clk;
  logic                                                    out_clk;
  logic                                                    dma_clk;

  // recovery registers
  logic                                                    rcv_reg_valid;
  logic                                                    rcv_reg_ready;
  logic                                                    rcv_reg_write;
  logic           [           12:0]                        rcv_reg_addr;
  logic           [           31:0]                        rcv_reg_wdata;
  logic                                                    rcv_reg_rvalid;
  logic           [           31:0]                        rcv_reg_rdata;
  logic                                                    cnt_valid;
  cnt_event_t                                              cnt;
  logic                                                    status_valid;
  chan_status_t                                            status;
  logic                                                    halt_valid;
  logic           [  CHANNEL_W-1:0]                        halt_channel;
  logic                                                    quiesced_valid;
  logic           [  CHANNEL_W-1:0]                        quiesced_channel;
  logic                                                    fix_valid;
  cnt_fix_t                                                fix;
  logic                                                    fix_room;
  logic                                                    fix_busy;
  logic                                                    release_staged;

  logic           [NUM_CLASSES-1:0][                  7:0] class_share;
  logic                                                    dma_valid;
  logic                                                    dma_ready;
  logic                                                    dma_beat_ready;
  logic                                                    dma_clocked;
  dma_beat_t                                               dma_beat;
  ring_cfg_t      [  NUM_RINGS-1:0]                        ring_cfg;
  logic           [  NUM_RINGS-1:0]                        ring_irq_ack;
  ring_status_t   [  NUM_RINGS-1:0]                        ring_status;
  logic                                                    dma_error;

  assign units_init_done = lkp_init_done & hdr_init_done & seq_init_done & gap_init_done &
      buf_init_done & rcv_init_done;
  assign dlv_stall = out_stall | gap_stall | rcv_stall;

  // ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign dec_valid[port] = seq_dec_valid && (seq_dec.port == PORT_W'(port));

    dfh_rx u_rx (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_init_done  (init_done),
        .i_test_mode  (i_test_mode),
        .i_clk_en     (port_clk_en[port]),
        .o_wake       (port_wake[port]),
        .o_busy       (port_busy[port]),
        .i_ptp_time_ns(i_ptp_time_ns),
        .i_rx_tvalid  (i_rx_tvalid[port]),
        .i_rx_tdata   (i_rx_tdata[port]),
        .i_rx_tkeep   (i_rx_tkeep[port]),
        .i_rx_tlast   (i_rx_tlast[port]),
        .i_rx_tuser   (i_rx_tuser[port]),
        .o_sum_valid  (sum_valid[port]),
        .i_sum_ready  (sum_ready[port]),
        .o_sum        (sum[port]),
        .i_dec_valid  (dec_valid[port]),
        .i_dec        (seq_dec),
        .o_dlv_valid  (dlv_valid[port]),
        .i_dlv_ready  (dlv_ready[port]),
        .o_dlv_tag    (dlv_tag[port]),
        .o_dlv_data   (dlv_data[port]),
        .o_dlv_last   (dlv_last[port]),
        .o_hold_valid (hold_valid[port]),
        .i_hold_ready (hold_ready[port]),
        .o_hold_tag   (hold_tag[port]),
        .o_hold_data  (hold_data[port]),
        .o_hold_last  (hold_last[port]),
        .o_cnt_inc    (port_cnt_inc[port])
    );
  end

  // lookup
  dfh_lkp u_lkp (
      .i_clk        (lkp_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (lkp_init_done),
      .i_sum_valid  (sum_valid),
      .o_sum_ready  (sum_ready),
      .i_sum        (sum),
      .i_stall      (dlv_stall),
      .o_res_valid  (res_valid),
      .o_res        (res),
      .i_cmd_valid  (lkp_cmd_valid),
      .o_cmd_ready  (lkp_cmd_ready),
      .i_cmd        (lkp_cmd),
      .o_reply_valid(lkp_reply_valid),
      .o_reply      (lkp_reply),
      .o_entries    (lkp_entries)
  );

  // An expiry event offered to a stopped header unit is not taken, and its valid wakes the unit
  // for the next cycle, so open gaps do not keep dfh_hdr clocked. Test mode clocks the unit
  // whatever its enable, so it counts here as well.
  assign hdr_clocked = unit_clk_en[UNIT_HDR] || i_test_mode;
  assign rcv_event_ready = hdr_rcv_event_ready && hdr_clocked;

  // header extraction
  dfh_hdr u_hdr (
      .i_clk        (hdr_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (hdr_init_done),
      .i_res_valid  (res_valid),
      .i_res        (res),
      .i_event_valid(csr_event_valid),
      .o_event_ready(csr_event_ready),
      .i_event      (csr_event),
      .i_rcv_event_valid(rcv_event_valid),
      .o_rcv_event_ready(hdr_rcv_event_ready),
      .i_rcv_event      (rcv_event),
      .i_stall      (dlv_stall),
      .o_pkt_valid  (pkt_valid),
      .o_pkt        (pkt),
      .i_tbl_valid  (tbl_valid),
      .o_tbl_ready  (tbl_ready),
      .i_tbl_write  (tbl_write),
      .i_tbl_desc   (tbl_desc),
      .i_tbl_index  (tbl_index),
      .i_tbl_word   (tbl_word),
      .i_tbl_wdata  (tbl_wdata),
      .o_tbl_rvalid (tbl_rvalid),
      .o_tbl_rdata  (tbl_rdata)
  );

  // sequencing
  dfh_seq u_seq (
      .i_clk         (seq_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (seq_init_done),
      .i_pkt_valid   (pkt_valid),
      .i_pkt         (pkt),
      .o_dec_valid   (seq_dec_valid),
      .o_dec         (seq_dec),
      .o_dlv_valid   (seq_dlv_valid),
      .o_dlv         (seq_dlv),
      .o_cnt_valid   (cnt_valid),
      .o_cnt         (cnt),
      .o_status_valid(status_valid),
      .o_status      (status),
      .o_halt_valid  (halt_valid),
      .o_halt_channel(halt_channel),
      .i_watermark     (watermark),
      .i_cell_valid    (cell_valid),
      .i_cell          (offer_cell),
      .o_cell_take     (cell_take),
      .i_rec_valid     (rec_valid),
      .i_rec           (rec),
      .i_rec_tag       (rec_tag),
      .o_rec_take      (rec_take),
      .i_ctrl_valid    (ctrl_valid),
      .i_ctrl          (ctrl),
      .o_ctrl_take     (ctrl_take),
      .i_ctrl_second_valid(ctrl_second_valid),
      .i_ctrl_second   (ctrl_second),
      .o_ctrl_second_take(ctrl_second_take),
      .o_gap_rd_valid  (gap_rd_valid),
      .o_gap_rd_channel(gap_rd_channel),
      .i_pop_count     (pop_count),
      .i_freed_cells   (freed_cells),
      .i_freed_total   (freed_total),
      .i_pop_valid     (pop_valid),
      .i_pop_channel   (pop_channel),
      .o_gap_cmd_valid (gap_cmd_valid),
      .o_gap_cmd       (gap_cmd),
      .o_hold_valid    (hold_entry_valid),
      .o_hold          (hold_entry),
      .o_gap_upd_valid (gap_upd_valid),
      .o_gap_upd       (gap_upd)
  );

  // gap tracker and release engine
  dfh_gap u_gap (
      .i_clk         (gap_clk),
      .i_rst_n       (i_rst_n),
      .i_test_mode   (i_test_mode),
      .o_init_done   (gap_init_done),
      .i_group_gating(group_gating),
      .o_group_clk_en(gap_group_clk_en),
      .o_busy        (gap_busy),
      .i_cmd_valid   (gap_cmd_valid),
      .i_cmd         (gap_cmd),
      .o_stall       (gap_stall),
      .o_rec_valid   (rec_valid),
      .o_rec         (rec),
      .o_rec_tag     (rec_tag),
      .i_rec_take    (rec_take),
      .o_ctrl_valid  (ctrl_valid),
      .o_ctrl        (ctrl),
      .i_ctrl_take   (ctrl_take),
      .o_ctrl_second_valid(ctrl_second_valid),
      .o_ctrl_second (ctrl_second),
      .i_ctrl_second_take(ctrl_second_take),
      .i_rd_valid    (gap_rd_valid),
      .i_rd_channel  (gap_rd_channel),
      .o_pop_count   (pop_count),
      .o_freed_cells (freed_cells),
      .o_freed_total (freed_total),
      .o_pop_valid   (pop_valid),
      .o_pop_channel (pop_channel),
      .o_written_cell(written_cell),
      .i_written     (written),
      .o_deq_valid   (deq_valid),
      .i_deq_ready   (deq_ready),
      .o_deq_cell    (deq_cell),
      .o_deq_discard (deq_discard),
      .o_rel_valid   (rel_valid),
      .o_rel         (rel),
      .i_rel_room    (rel_room),
      .i_direct_busy (direct_busy),
      .i_free_valid  (free_valid),
      .i_free        (cell_free),
      .o_free_records(free_records)
  );

  // reorder buffer
  dfh_buf u_buf (
      .i_clk          (buf_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (buf_init_done),
      .o_cell_valid   (cell_valid),
      .o_cell         (offer_cell),
      .i_cell_take    (cell_take),
      .i_hold_valid   (hold_entry_valid),
      .i_hold         (hold_entry),
      .i_port_valid   (hold_valid),
      .o_port_ready   (hold_ready),
      .i_port_tag     (hold_tag),
      .i_port_data    (hold_data),
      .i_port_last    (hold_last),
      .i_written_cell (written_cell),
      .o_written      (written),
      .i_deq_valid    (deq_valid),
      .o_deq_ready    (deq_ready),
      .i_deq_cell     (deq_cell),
      .i_deq_discard  (deq_discard),
      .o_rel_valid    (relrow_valid),
      .i_rel_ready    (relrow_ready),
      .o_rel_cell     (relrow_cell),
      .o_rel_header   (relrow_header),
      .o_rel_data     (relrow_data),
      .o_rel_last     (relrow_last),
      .o_free_valid   (free_valid),
      .o_free         (cell_free),
      .i_bank_sleep   (bank_sleep),
      .o_bank_cells   (bank_cells),
      .o_bank_wake_req(bank_wake_req),
      .o_busy         (buf_busy)
  );

  // recovery engine, with its time base on the free-running clock
  dfh_rcv_time u_rcv_time (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_engine_clk_en(unit_clk_en[UNIT_RCV] || i_test_mode),
      .o_now_us       (rcv_now_us),
      .o_step         (rcv_step),
      .o_long_stop    (rcv_long_stop)
  );

  dfh_rcv u_rcv (
      .i_clk        (rcv_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (rcv_init_done),
      .i_now_us     (rcv_now_us),
      .i_step       (rcv_step),
      .i_long_stop  (rcv_long_stop),
      .i_upd_valid  (gap_upd_valid),
      .i_upd        (gap_upd),
      .o_event_valid(rcv_event_valid),
      .i_event_ready(rcv_event_ready),
      .o_event      (rcv_event),
      .o_req_tvalid (o_req_tvalid),
      .i_req_tready (i_req_tready),
      .o_req_tdata  (o_req_tdata),
      .o_req_tkeep  (o_req_tkeep),
      .o_req_tlast  (o_req_tlast),
      .o_req_tdest  (o_req_tdest),
      .i_reg_valid  (rcv_reg_valid),
      .o_reg_ready  (rcv_reg_ready),
      .i_reg_write  (rcv_reg_write),
      .i_reg_addr   (rcv_reg_addr),
      .i_reg_wdata  (rcv_reg_wdata),
      .o_reg_rvalid (rcv_reg_rvalid),
      .o_reg_rdata  (rcv_reg_rdata),
      .o_stall      (rcv_stall),
      .o_busy       (rcv_busy)
  );

  // message output
  dfh_out u_out (
      .i_clk             (out_clk),
      .i_rst_n           (i_rst_n),
      .i_test_mode       (i_test_mode),
      .i_group_gating    (group_gating),
      .o_group_clk_en    (out_group_clk_en),
      .i_dlv_valid       (seq_dlv_valid),
      .i_dlv             (seq_dlv),
      .o_dlv_stall       (out_stall),
      .i_rel_valid       (rel_valid),
      .i_rel             (rel),
      .o_rel_room        (rel_room),
      .o_direct_busy     (direct_busy),
      .i_relrow_valid    (relrow_valid),
      .o_relrow_ready    (relrow_ready),
      .i_relrow_cell     (relrow_cell),
      .i_relrow_header   (relrow_header),
      .i_relrow_data     (relrow_data),
      .i_relrow_last     (relrow_last),
      .i_port_valid      (dlv_valid),
      .o_port_ready      (dlv_ready),
      .i_port_tag        (dlv_tag),
      .i_port_data       (dlv_data),
      .i_port_last       (dlv_last),
      .i_class_share     (class_share),
      .o_out_tvalid      (o_out_tvalid),
      .i_out_tready      (i_out_tready),
      .o_out_tdata       (o_out_tdata),
      .o_out_tkeep       (o_out_tkeep),
      .o_out_tlast       (o_out_tlast),
      .o_dma_valid       (dma_valid),
      .i_dma_ready       (dma_ready),
      .o_dma             (dma_beat),
      .o_quiesced_valid  (quiesced_valid),
      .o_quiesced_channel(quiesced_channel),
      .o_fix_valid       (fix_valid),
      .o_fix             (fix),
      .i_fix_room        (fix_room),
      .o_fix_busy        (fix_busy),
      .o_release_staged  (release_staged)
  );

  // a beat offered to a stopped dma unit waits for the cycle its valid wakes the unit
  assign dma_clocked = unit_clk_en[UNIT_DMA] || i_test_mode;
  assign dma_ready = dma_beat_ready && dma_clocked;

  // host rings, which also hold a quiesce report until the records before it are written
  logic ring_quiesced_valid;
  logic [CHANNEL_W-1:0] ring_quiesced_channel;

  dfh_dma u_dma (
      .i_clk        (dma_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (dma_valid),
      .o_beat_ready (dma_beat_ready),
      .i_beat       (dma_beat),
      .i_ring_cfg   (ring_cfg),
      .i_irq_ack    (ring_irq_ack),
      .o_ring_status(ring_status),
      .o_write_error(dma_error),
      .i_quiesce_valid   (quiesced_valid),
      .i_quiesce_channel (quiesced_channel),
      .o_quiesced_valid  (ring_quiesced_valid),
      .o_quiesced_channel(ring_quiesced_channel),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_busy       (dma_busy)
  );

  // registers
  dfh_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_test_mode       (i_test_mode),
      .i_gating          (group_gating),
      .i_csr_awvalid     (i_csr_awvalid),
      .o_csr_awready     (o_csr_awready),
      .i_csr_awaddr      (i_csr_awaddr),
      .i_csr_awprot      (i_csr_awprot),
      .i_csr_wvalid      (i_csr_wvalid),
      .o_csr_wready      (o_csr_wready),
      .i_csr_wdata       (i_csr_wdata),
      .i_csr_wstrb       (i_csr_wstrb),
      .o_csr_bvalid      (o_csr_bvalid),
      .i_csr_bready      (i_csr_bready),
      .o_csr_bresp       (o_csr_bresp),
      .i_csr_arvalid     (i_csr_arvalid),
      .o_csr_arready     (o_csr_arready),
      .i_csr_araddr      (i_csr_araddr),
      .i_csr_arprot      (i_csr_arprot),
      .o_csr_rvalid      (o_csr_rvalid),
      .i_csr_rready      (i_csr_rready),
      .o_csr_rdata       (o_csr_rdata),
      .o_csr_rresp       (o_csr_rresp),
      .i_units_init_done (units_init_done),
      .o_init_done       (init_done),
      .o_lkp_cmd_valid   (lkp_cmd_valid),
      .i_lkp_cmd_ready   (lkp_cmd_ready),
      .o_lkp_cmd         (lkp_cmd),
      .i_lkp_reply_valid (lkp_reply_valid),
      .i_lkp_reply       (lkp_reply),
      .i_lkp_entries     (lkp_entries),
      .o_tbl_valid       (tbl_valid),
      .i_tbl_ready       (tbl_ready),
      .o_tbl_write       (tbl_write),
      .o_tbl_desc        (tbl_desc),
      .o_tbl_index       (tbl_index),
      .o_tbl_word        (tbl_word),
      .o_tbl_wdata       (tbl_wdata),
      .i_tbl_rvalid      (tbl_rvalid),
      .i_tbl_rdata       (tbl_rdata),
      .o_event_valid     (csr_event_valid),
      .i_event_ready     (csr_event_ready),
      .o_event           (csr_event),
      .o_rcv_reg_valid   (rcv_reg_valid),
      .i_rcv_reg_ready   (rcv_reg_ready),
      .o_rcv_reg_write   (rcv_reg_write),
      .o_rcv_reg_addr    (rcv_reg_addr),
      .o_rcv_reg_wdata   (rcv_reg_wdata),
      .i_rcv_reg_rvalid  (rcv_reg_rvalid),
      .i_rcv_reg_rdata   (rcv_reg_rdata),
      .o_watermark       (watermark),
      .i_free_records    (free_records),
      .o_pmu_control     (pmu_control),
      .o_pmu_idle        (pmu_idle),
      .i_pmu_status      (CSR_DATA_W'(pmu_status)),
      .o_regs_active     (regs_active),
      .i_status_valid    (status_valid),
      .i_status          (status),
      .i_quiesced_valid  (ring_quiesced_valid),
      .i_quiesced_channel(ring_quiesced_channel),
      .i_halt_valid      (halt_valid),
      .i_halt_channel    (halt_channel),
      .i_cnt_valid       (cnt_valid),
      .i_cnt             (cnt),
      .i_port_cnt_inc    (port_cnt_inc),
      .i_fix_valid       (fix_valid),
      .i_fix             (fix),
      .o_fix_room        (fix_room),
      .i_fix_busy        (fix_busy),
      .o_class_share     (class_share),
      .o_ring_cfg        (ring_cfg),
      .o_ring_irq_ack    (ring_irq_ack),
      .i_ring_status     (ring_status),
      .i_dma_error       (dma_error),
      .o_irq             (o_irq)
  );

  // activity seen by the power manager
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_cmd_pending_r <= 1'b0;
    end else begin
      if (lkp_cmd_valid && lkp_cmd_ready) begin
        lkp_cmd_pending_r <= 1'b1;
      end else if (lkp_reply_valid) begin
        lkp_cmd_pending_r <= 1'b0;
      end
    end
  end

  // A gap record taken by dfh_seq comes back as a gap update three cycles later. Without an open
  // record dfh_rcv gets no other update, so the take announces its next work.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_take_r <= '0;
    end else begin
      rec_take_r <= {rec_take_r[0], rec_take};
    end
  end

  // A bank put to sleep can leave dfh_buf with too few awake free cells, which it checks on its own
  // clock. A new sleep therefore opens that clock for two cycles, the first to take the new sleep
  // state and the second for the busy line that this sets.
  assign bank_slept = (bank_sleep & ~bank_sleep_r) != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank_sleep_r <= '0;
      bank_slept_r <= 1'b0;
    end else begin
      bank_sleep_r <= bank_sleep;
      bank_slept_r <= bank_slept;
    end
  end

  // unit requests and busy states
  always_comb begin
    unit_req = '0;
    unit_busy = '0;
    unit_req[UNIT_LKP] = (sum_valid != '0) || lkp_cmd_valid;
    unit_busy[UNIT_LKP] = !lkp_init_done || lkp_cmd_pending_r || res_valid;
    unit_req[UNIT_HDR] = res_valid || csr_event_valid || (rcv_event_valid && rcv_event_ready) ||
        tbl_valid;
    unit_busy[UNIT_HDR] = !hdr_init_done || pkt_valid || tbl_rvalid;
    unit_req[UNIT_SEQ] = pkt_valid;
    unit_busy[UNIT_SEQ] = !seq_init_done || seq_dec_valid || seq_dlv_valid || cnt_valid ||
        status_valid || halt_valid || gap_cmd_valid || hold_entry_valid;
    unit_req[UNIT_GAP] = gap_cmd_valid || rec_take || ctrl_take || gap_rd_valid || free_valid;
    unit_busy[UNIT_GAP] = gap_busy;
    unit_req[UNIT_BUF] = cell_take || hold_entry_valid || (hold_valid != '0) || deq_valid;
    unit_busy[UNIT_BUF] = buf_busy;
    unit_req[UNIT_RCV] = (gap_upd_valid != '0) || rcv_reg_valid;
    unit_busy[UNIT_RCV] = rcv_busy;
    unit_req[UNIT_OUT] = seq_dlv_valid || (dlv_valid != '0) || rel_valid || relrow_valid;
    unit_busy[UNIT_OUT] = o_out_tvalid || dma_valid || out_stall || quiesced_valid ||
        (direct_busy != '0) || release_staged || fix_busy;
    unit_req[UNIT_DMA] = (dma_valid && dma_ready) || i_axi_bvalid || (ring_irq_ack != '0) ||
        quiesced_valid;
    unit_busy[UNIT_DMA] = dma_busy;
  end

  // A unit's requests come from the units that feed it, so it is woken for the next cycle while
  // one of them is active or has been within the drain time of its pipeline. The register file
  // wakes the units it drives while it is clocked.
  always_comb begin
    unit_wake = '0;
    unit_wake[UNIT_LKP] = (port_recent != '0) || regs_active;
    unit_wake[UNIT_HDR] = unit_recent[UNIT_LKP] || rcv_event_valid || regs_active;
    unit_wake[UNIT_SEQ] = unit_recent[UNIT_HDR] || unit_recent[UNIT_GAP] || unit_recent[UNIT_BUF];
    unit_wake[UNIT_GAP] = unit_recent[UNIT_HDR] || unit_recent[UNIT_SEQ] || unit_recent[UNIT_BUF];
    unit_wake[UNIT_BUF] = (port_recent != '0) || unit_recent[UNIT_SEQ] || unit_recent[UNIT_GAP] ||
        bank_slept || bank_slept_r;
    unit_wake[UNIT_RCV] = rec_take || (rec_take_r != '0) || regs_active;
    unit_wake[UNIT_OUT] = (port_recent != '0) || unit_recent[UNIT_SEQ] || unit_recent[UNIT_GAP] ||
        unit_recent[UNIT_BUF];
    unit_wake[UNIT_DMA] = dma_valid || regs_active;
  end

  // their outputs wake the next unit through a handshake instead
  logic [2:0] unused_recent;

  assign unused_recent = {unit_recent[UNIT_RCV], unit_recent[UNIT_OUT], unit_recent[UNIT_DMA]};

  // a group is clocked when the gate of either unit that holds its flops is open
  assign group_clk_en = (gap_group_clk_en & {NUM_GROUPS{unit_clk_en[UNIT_GAP]}}) |
      (out_group_clk_en & {NUM_GROUPS{unit_clk_en[UNIT_OUT]}});

`ifndef SYNTHESIS
  // a gated gap tracker or buffer is offered no work and has none of its own
  property p_gap_gated_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) !unit_clk_en[UNIT_GAP] |-> !gap_busy && !gap_cmd_valid
        && !rec_take && !ctrl_take && !gap_rd_valid && !free_valid;
  endproperty
  a_gap_gated_quiet :
  assert property (p_gap_gated_quiet);

  property p_buf_gated_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) !unit_clk_en[UNIT_BUF] |-> !buf_busy && !cell_take
        && !hold_entry_valid && (hold_valid == '0) && !deq_valid;
  endproperty
  a_buf_gated_quiet :
  assert property (p_buf_gated_quiet);

  // a stopped dfh_out holds no release selection or counter correction
  property p_out_gated_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) !unit_clk_en[UNIT_OUT] |-> !release_staged && !fix_busy
        && !fix_valid;
  endproperty
  a_out_gated_quiet :
  assert property (p_out_gated_quiet);
`endif

  // power manager and clock gates
  dfh_pmu u_pmu (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (i_test_mode),
      .i_control      (pmu_control_t'(CSR_DATA_W'(pmu_control))),
      .i_idle_cycles  (pmu_idle),
      .o_status       (pmu_status),
      .i_port_wake    (port_wake),
      .i_port_busy    (port_busy),
      .o_port_clk_en  (port_clk_en),
      .o_port_recent  (port_recent),
      .i_unit_wake    (unit_wake),
      .i_unit_req     (unit_req),
      .i_unit_busy    (unit_busy),
      .o_unit_clk_en  (unit_clk_en),
      .o_unit_recent  (unit_recent),
      .o_group_gating (group_gating),
      .i_group_clk_en (group_clk_en),
      .i_bank_cells   (bank_cells),
      .i_bank_wake_req(bank_wake_req),
      .o_bank_sleep   (bank_sleep)
  );

  dfh_clk_gate u_lkp_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_LKP]),
      .i_test_mode(i_test_mode),
      .o_clk      (lkp_clk)
  );

  dfh_clk_gate u_hdr_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_HDR]),
      .i_test_mode(i_test_mode),
      .o_clk      (hdr_clk)
  );

  dfh_clk_gate u_seq_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_SEQ]),
      .i_test_mode(i_test_mode),
      .o_clk      (seq_clk)
  );

  dfh_clk_gate u_gap_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_GAP]),
      .i_test_mode(i_test_mode),
      .o_clk      (gap_clk)
  );

  dfh_clk_gate u_buf_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_BUF]),
      .i_test_mode(i_test_mode),
      .o_clk      (buf_clk)
  );

  dfh_clk_gate u_rcv_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_RCV]),
      .i_test_mode(i_test_mode),
      .o_clk      (rcv_clk)
  );

  dfh_clk_gate u_out_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_OUT]),
      .i_test_mode(i_test_mode),
      .o_clk      (out_clk)
  );

  dfh_clk_gate u_dma_gate (
      .i_clk      (i_clk),
      .i_enable   (unit_clk_en[UNIT_DMA]),
      .i_test_mode(i_test_mode),
      .o_clk      (dma_clk)
  );

`ifndef SYNTHESIS
  // every unit gate is open in each cycle with work offered to the unit or held by it
  property p_unit_work_clocked;
    @(posedge i_clk) disable iff (!i_rst_n) ((unit_req | unit_busy) & ~unit_clk_en) == '0;
  endproperty
  a_unit_work_clocked :
  assert property (p_unit_work_clocked);
`endif

endmodule
