module dfh_gls_probe #(
    parameter int PKT_W       = 1,
    parameter int CELL_W      = 1,
    parameter int REC_W       = 1,
    parameter int TAG_W       = 1,
    parameter int CTRL_W      = 1,
    parameter int POP_W       = 1,
    parameter int FREED_W     = 1,
    parameter int CHANNEL_W   = 1,
    parameter int DEC_W       = 1,
    parameter int DLV_W       = 1,
    parameter int CNT_W       = 1,
    parameter int STATUS_W    = 1,
    parameter int CMD_W       = 1,
    parameter int HOLD_W      = 1,
    parameter int UPDATES     = 1,
    parameter int UPD_W       = 1,
    parameter int BEFORE      = 400,
    parameter int AFTER       = 3000,
    localparam int IN_W       = 2 + PKT_W + 14 + 1 + CELL_W + 1 + REC_W + TAG_W + 2 + 2 * CTRL_W +
        POP_W + 2 * FREED_W + 1 + CHANNEL_W,
    localparam int OUT_W      = 2 + DEC_W + 1 + DLV_W + 1 + CNT_W + 1 + STATUS_W + 1 + CHANNEL_W + 5 +
        CHANNEL_W + 1 + CMD_W + 1 + HOLD_W + UPDATES + UPDATES * UPD_W
) (
    input logic                           i_clk,
    input logic                           i_rst_n,
    input logic                           i_pkt_valid,
    input logic [              PKT_W-1:0] i_pkt,
    input logic [                   13:0] i_watermark,
    input logic                           i_cell_valid,
    input logic [             CELL_W-1:0] i_cell,
    input logic                           i_rec_valid,
    input logic [              REC_W-1:0] i_rec,
    input logic [              TAG_W-1:0] i_rec_tag,
    input logic                           i_ctrl_valid,
    input logic [             CTRL_W-1:0] i_ctrl,
    input logic                           i_ctrl_second_valid,
    input logic [             CTRL_W-1:0] i_ctrl_second,
    input logic [              POP_W-1:0] i_pop_count,
    input logic [            FREED_W-1:0] i_freed_cells,
    input logic [            FREED_W-1:0] i_freed_total,
    input logic                           i_pop_valid,
    input logic [          CHANNEL_W-1:0] i_pop_channel,
    input logic                           o_init_done,
    input logic                           o_dec_valid,
    input logic [              DEC_W-1:0] o_dec,
    input logic                           o_dlv_valid,
    input logic [              DLV_W-1:0] o_dlv,
    input logic                           o_cnt_valid,
    input logic [              CNT_W-1:0] o_cnt,
    input logic                           o_status_valid,
    input logic [           STATUS_W-1:0] o_status,
    input logic                           o_halt_valid,
    input logic [          CHANNEL_W-1:0] o_halt_channel,
    input logic                           o_cell_take,
    input logic                           o_rec_take,
    input logic                           o_ctrl_take,
    input logic                           o_ctrl_second_take,
    input logic                           o_gap_rd_valid,
    input logic [          CHANNEL_W-1:0] o_gap_rd_channel,
    input logic                           o_gap_cmd_valid,
    input logic [              CMD_W-1:0] o_gap_cmd,
    input logic                           o_hold_valid,
    input logic [             HOLD_W-1:0] o_hold,
    input logic [            UPDATES-1:0] o_gap_upd_valid,
    input logic [    UPDATES*UPD_W-1:0]   o_gap_upd
);

  logic [IN_W-1:0] inputs;
  logic [OUT_W-1:0] outputs;
  logic [IN_W-1:0] history_in[BEFORE];
  logic [OUT_W-1:0] history_out[BEFORE];
  logic rst_seen;
  int resets;
  int cycle;
  int after;
  int file;

  assign inputs = {
    i_rst_n,
    i_pkt_valid,
    i_pkt,
    i_watermark,
    i_cell_valid,
    i_cell,
    i_rec_valid,
    i_rec,
    i_rec_tag,
    i_ctrl_valid,
    i_ctrl,
    i_ctrl_second_valid,
    i_ctrl_second,
    i_pop_count,
    i_freed_cells,
    i_freed_total,
    i_pop_valid,
    i_pop_channel
  };
  assign outputs = {
    o_init_done,
    o_dec_valid,
    o_dec,
    o_dlv_valid,
    o_dlv,
    o_cnt_valid,
    o_cnt,
    o_status_valid,
    o_status,
    o_halt_valid,
    o_halt_channel,
    o_cell_take,
    o_rec_take,
    o_ctrl_take,
    o_ctrl_second_take,
    o_gap_rd_valid,
    o_gap_rd_channel,
    o_gap_cmd_valid,
    o_gap_cmd,
    o_hold_valid,
    o_hold,
    o_gap_upd_valid,
    o_gap_upd
  };

  // widths for the gate-level testbench
  initial begin
    string name;
    int defines;
    if (!$value$plusargs("gls_record=%s", name)) name = "";
    file = 0;
    if (name != "") begin
      file = $fopen(name, "w");
      defines = $fopen({name, ".defines"}, "w");
      $fdisplay(defines, "+define+GLS_PKT_W=%0d", PKT_W);
      $fdisplay(defines, "+define+GLS_CELL_W=%0d", CELL_W);
      $fdisplay(defines, "+define+GLS_REC_W=%0d", REC_W);
      $fdisplay(defines, "+define+GLS_TAG_W=%0d", TAG_W);
      $fdisplay(defines, "+define+GLS_CTRL_W=%0d", CTRL_W);
      $fdisplay(defines, "+define+GLS_POP_W=%0d", POP_W);
      $fdisplay(defines, "+define+GLS_FREED_W=%0d", FREED_W);
      $fdisplay(defines, "+define+GLS_CHANNEL_W=%0d", CHANNEL_W);
      $fdisplay(defines, "+define+GLS_DEC_W=%0d", DEC_W);
      $fdisplay(defines, "+define+GLS_DLV_W=%0d", DLV_W);
      $fdisplay(defines, "+define+GLS_CNT_W=%0d", CNT_W);
      $fdisplay(defines, "+define+GLS_STATUS_W=%0d", STATUS_W);
      $fdisplay(defines, "+define+GLS_CMD_W=%0d", CMD_W);
      $fdisplay(defines, "+define+GLS_HOLD_W=%0d", HOLD_W);
      $fdisplay(defines, "+define+GLS_UPDATES=%0d", UPDATES);
      $fdisplay(defines, "+define+GLS_UPD_W=%0d", UPD_W);
      $fclose(defines);
    end
  end

  // The ports are sampled at each rising edge, the last BEFORE cycles ahead of the first reset in
  // mid-traffic and AFTER cycles once it ends.
  always @(posedge i_clk) begin
    if (file != 0) begin
      cycle <= cycle + 1;
      rst_seen <= i_rst_n;
      history_in[cycle%BEFORE] <= inputs;
      history_out[cycle%BEFORE] <= outputs;
      if ((resets == 0) && rst_seen && !i_rst_n) begin
        resets <= 1;
        for (int index = 0; index < BEFORE; index++) begin
          if (cycle - BEFORE + index >= 0) begin
            $fdisplay(file, "%h %h", history_in[(cycle+index)%BEFORE],
                      history_out[(cycle+index)%BEFORE]);
          end
        end
      end
      if ((resets == 1) || (rst_seen && !i_rst_n)) begin
        if (after < AFTER) begin
          $fdisplay(file, "%h %h", inputs, outputs);
          if (i_rst_n) after <= after + 1;
        end else begin
          $fclose(file);
          file = 0;
        end
      end
    end
  end

  initial begin
    cycle = 0;
    resets = 0;
    after = 0;
    rst_seen = 1'b0;
  end

endmodule
