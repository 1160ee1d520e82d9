module dfh_hdr
  import dfh_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // lookup results
    input logic        i_res_valid,
    input lkp_result_t i_res,

    // events, taken in cycles without a lookup result
    input  logic       i_event_valid,
    output logic       o_event_ready,
    input  seq_event_t i_event,

    // downstream delivery-order queues are nearly full, take no event
    input logic i_stall,

    // to the channel pipeline
    output logic     o_pkt_valid,
    output seq_pkt_t o_pkt,

    // table access, channel table (i_tbl_desc low) or descriptor table
    input  logic                 i_tbl_valid,
    output logic                 o_tbl_ready,
    input  logic                 i_tbl_write,
    input  logic                 i_tbl_desc,
    input  logic [CHANNEL_W-1:0] i_tbl_index,
    input  logic [          2:0] i_tbl_word,
    input  logic [         31:0] i_tbl_wdata,
    output logic                 o_tbl_rvalid,
    output logic [         31:0] o_tbl_rdata
);

endmodule
