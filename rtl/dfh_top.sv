module dfh_top
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // clock gates come from the power manager, which this build does not contain
    /* verilator lint_off UNUSEDSIGNAL */
    input logic i_test_mode,
    /* verilator lint_on UNUSEDSIGNAL */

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
    // request frames come from the recovery engine, which this build does not contain
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                  i_req_tready,
    /* verilator lint_on UNUSEDSIGNAL */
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
  // held payload goes to the reorder buffer, which this build does not contain
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  NUM_PORTS-1:0]                        hold_valid;
  logic           [  NUM_PORTS-1:0][            TAG_W-1:0] hold_tag;
  logic           [  NUM_PORTS-1:0][            ROW_W-1:0] hold_data;
  logic           [  NUM_PORTS-1:0]                        hold_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic           [  NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] port_cnt_inc;

  logic                                                    res_valid;
  lkp_result_t                                             res;
  logic                                                    lkp_cmd_valid;
  logic                                                    lkp_cmd_ready;
  lkp_cmd_t                                                lkp_cmd;
  logic                                                    lkp_reply_valid;
  lkp_reply_t                                              lkp_reply;
  logic           [           11:0]                        lkp_entries;

  logic                                                    event_valid;
  logic                                                    event_ready;
  seq_event_t                                              event_in;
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
  logic                                                    cnt_valid;
  cnt_event_t                                              cnt;
  logic                                                    status_valid;
  chan_status_t                                            status;
  logic                                                    halt_valid;
  logic           [  CHANNEL_W-1:0]                        halt_channel;
  logic                                                    quiesced_valid;
  logic           [  CHANNEL_W-1:0]                        quiesced_channel;

  logic           [NUM_CLASSES-1:0][                  7:0] class_share;
  logic                                                    dma_valid;
  logic                                                    dma_ready;
  dma_beat_t                                               dma_beat;
  ring_cfg_t      [  NUM_RINGS-1:0]                        ring_cfg;
  logic           [  NUM_RINGS-1:0]                        ring_irq_ack;
  ring_status_t   [  NUM_RINGS-1:0]                        ring_status;
  logic                                                    dma_error;

  assign units_init_done = lkp_init_done & hdr_init_done & seq_init_done;

  // ports
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign dec_valid[port] = seq_dec_valid && (seq_dec.port == PORT_W'(port));

    dfh_rx u_rx (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_init_done  (init_done),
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
        .i_hold_ready (1'b0),
        .o_hold_tag   (hold_tag[port]),
        .o_hold_data  (hold_data[port]),
        .o_hold_last  (hold_last[port]),
        .o_cnt_inc    (port_cnt_inc[port])
    );
  end

  // lookup
  dfh_lkp u_lkp (
      .i_clk        (i_clk),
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

  // header extraction
  dfh_hdr u_hdr (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_init_done  (hdr_init_done),
      .i_res_valid  (res_valid),
      .i_res        (res),
      .i_event_valid(event_valid),
      .o_event_ready(event_ready),
      .i_event      (event_in),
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
      .i_clk         (i_clk),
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
      .o_halt_channel(halt_channel)
  );

  // message output
  dfh_out u_out (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dlv_valid       (seq_dlv_valid),
      .i_dlv             (seq_dlv),
      .o_dlv_stall       (dlv_stall),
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
      .o_quiesced_channel(quiesced_channel)
  );

  // host rings
  dfh_dma u_dma (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (dma_valid),
      .o_beat_ready (dma_ready),
      .i_beat       (dma_beat),
      .i_ring_cfg   (ring_cfg),
      .i_irq_ack    (ring_irq_ack),
      .o_ring_status(ring_status),
      .o_write_error(dma_error),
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
      .i_axi_bresp  (i_axi_bresp)
  );

  // registers
  dfh_csr u_csr (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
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
      .o_event_valid     (event_valid),
      .i_event_ready     (event_ready),
      .o_event           (event_in),
      .i_status_valid    (status_valid),
      .i_status          (status),
      .i_quiesced_valid  (quiesced_valid),
      .i_quiesced_channel(quiesced_channel),
      .i_halt_valid      (halt_valid),
      .i_halt_channel    (halt_channel),
      .i_cnt_valid       (cnt_valid),
      .i_cnt             (cnt),
      .i_port_cnt_inc    (port_cnt_inc),
      .o_class_share     (class_share),
      .o_ring_cfg        (ring_cfg),
      .o_ring_irq_ack    (ring_irq_ack),
      .i_ring_status     (ring_status),
      .i_dma_error       (dma_error),
      .o_irq             (o_irq)
  );

  // no recovery engine, so no request frame
  assign o_req_tvalid = 1'b0;
  assign o_req_tdata  = '0;
  assign o_req_tkeep  = '0;
  assign o_req_tlast  = 1'b0;
  assign o_req_tdest  = '0;

endmodule
