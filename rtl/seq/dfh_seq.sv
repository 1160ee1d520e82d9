module dfh_seq
  import dfh_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // packets and events
    input logic     i_pkt_valid,
    input seq_pkt_t i_pkt,

    // decisions to the ports, in pipeline order
    output logic           o_dec_valid,
    output port_decision_t o_dec,

    // delivery-order entries to dfh_out, in pipeline order
    output logic       o_dlv_valid,
    output dlv_entry_t o_dlv,

    // counter row updates
    output logic       o_cnt_valid,
    output cnt_event_t o_cnt,

    // answer to a status read event
    output logic         o_status_valid,
    output chan_status_t o_status,

    // a channel halted on a session change
    output logic                 o_halt_valid,
    output logic [CHANNEL_W-1:0] o_halt_channel
);

endmodule
