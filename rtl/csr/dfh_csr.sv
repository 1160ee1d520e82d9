module dfh_csr
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

    // settings and status of other units
    output logic         [NUM_CLASSES-1:0][7:0] o_class_share,
    output ring_cfg_t    [  NUM_RINGS-1:0]      o_ring_cfg,
    output logic         [  NUM_RINGS-1:0]      o_ring_irq_ack,
    input  ring_status_t [  NUM_RINGS-1:0]      i_ring_status,
    input  logic                                i_dma_error,

    output logic [NUM_IRQ-1:0] o_irq
);

endmodule
