module dfh_out
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // delivery-order entries from the channel pipeline
    input  logic       i_dlv_valid,
    input  dlv_entry_t i_dlv,
    output logic       o_dlv_stall,

    // delivered payload from the port fifos
    input  logic [NUM_PORTS-1:0]            i_port_valid,
    output logic [NUM_PORTS-1:0]            o_port_ready,
    input  logic [NUM_PORTS-1:0][TAG_W-1:0] i_port_tag,
    input  logic [NUM_PORTS-1:0][ROW_W-1:0] i_port_data,
    input  logic [NUM_PORTS-1:0]            i_port_last,

    // minimum share per class, in beats out of 256
    input logic [NUM_CLASSES-1:0][7:0] i_class_share,

    // message stream
    output logic                  o_out_tvalid,
    input  logic                  i_out_tready,
    output logic [OUT_DATA_W-1:0] o_out_tdata,
    output logic [OUT_KEEP_W-1:0] o_out_tkeep,
    output logic                  o_out_tlast,

    // messages for the host rings
    output logic      o_dma_valid,
    input  logic      i_dma_ready,
    output dma_beat_t o_dma,

    // a quiesce item has left
    output logic                 o_quiesced_valid,
    output logic [CHANNEL_W-1:0] o_quiesced_channel
);

endmodule
