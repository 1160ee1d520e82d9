module dfh_top
  import dfh_pkg::*;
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

endmodule
