module dfh_rx
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input logic [TIME_W-1:0] i_ptp_time_ns,

    // mac receive
    input logic                  i_rx_tvalid,
    input logic [MAC_DATA_W-1:0] i_rx_tdata,
    input logic [MAC_KEEP_W-1:0] i_rx_tkeep,
    input logic                  i_rx_tlast,
    input logic                  i_rx_tuser,

    // summary to the port arbiter
    output logic         o_sum_valid,
    input  logic         i_sum_ready,
    output pkt_summary_t o_sum,

    // decision from the channel pipeline
    input logic           i_dec_valid,
    input port_decision_t i_dec,

    // delivered payload to dfh_out
    output logic             o_dlv_valid,
    input  logic             i_dlv_ready,
    output logic [TAG_W-1:0] o_dlv_tag,
    output logic [ROW_W-1:0] o_dlv_data,
    output logic             o_dlv_last,

    // held payload to dfh_buf
    output logic             o_hold_valid,
    input  logic             i_hold_ready,
    output logic [TAG_W-1:0] o_hold_tag,
    output logic [ROW_W-1:0] o_hold_data,
    output logic             o_hold_last,

    // port counter increments, one bit per port_counter_e
    output logic [NUM_PORT_COUNTERS-1:0] o_cnt_inc
);

endmodule
