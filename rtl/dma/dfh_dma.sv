module dfh_dma
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // messages from dfh_out
    input  logic      i_beat_valid,
    output logic      o_beat_ready,
    input  dma_beat_t i_beat,

    // ring registers
    input  ring_cfg_t    [NUM_RINGS-1:0] i_ring_cfg,
    input  logic         [NUM_RINGS-1:0] i_irq_ack,
    output ring_status_t [NUM_RINGS-1:0] o_ring_status,
    output logic                         o_write_error,

    // host memory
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
    input  logic [           1:0] i_axi_bresp
);

endmodule
