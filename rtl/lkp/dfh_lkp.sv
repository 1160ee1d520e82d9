module dfh_lkp
  import dfh_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // summaries from the ports
    input  logic         [NUM_PORTS-1:0] i_sum_valid,
    output logic         [NUM_PORTS-1:0] o_sum_ready,
    input  pkt_summary_t [NUM_PORTS-1:0] i_sum,

    // downstream delivery-order queues are nearly full, issue no packet
    input logic i_stall,

    // one result per issued summary, at most 7 in every 8 cycles
    output logic        o_res_valid,
    output lkp_result_t o_res,

    // insert and delete engine
    input  logic              i_cmd_valid,
    output logic              o_cmd_ready,
    input  lkp_cmd_t          i_cmd,
    output logic              o_reply_valid,
    output lkp_reply_t        o_reply,
    output logic       [11:0] o_entries
);

endmodule
