`timescale 1ns / 1ps

module tb_gls_seq;

  localparam PKT_W = `GLS_PKT_W;
  localparam CELL_W = `GLS_CELL_W;
  localparam REC_W = `GLS_REC_W;
  localparam TAG_W = `GLS_TAG_W;
  localparam CTRL_W = `GLS_CTRL_W;
  localparam POP_W = `GLS_POP_W;
  localparam FREED_W = `GLS_FREED_W;
  localparam CHANNEL_W = `GLS_CHANNEL_W;
  localparam DEC_W = `GLS_DEC_W;
  localparam DLV_W = `GLS_DLV_W;
  localparam CNT_W = `GLS_CNT_W;
  localparam STATUS_W = `GLS_STATUS_W;
  localparam CMD_W = `GLS_CMD_W;
  localparam HOLD_W = `GLS_HOLD_W;
  localparam UPDATES = `GLS_UPDATES;
  localparam UPD_W = `GLS_UPD_W;
  localparam IN_W = 2 + PKT_W + 14 + 1 + CELL_W + 1 + REC_W + TAG_W + 2 + 2 * CTRL_W + POP_W +
      2 * FREED_W + 1 + CHANNEL_W;
  localparam OUT_W = 2 + DEC_W + 1 + DLV_W + 1 + CNT_W + 1 + STATUS_W + 1 + CHANNEL_W + 5 +
      CHANNEL_W + 1 + CMD_W + 1 + HOLD_W + UPDATES + UPDATES * UPD_W;
  localparam INIT_LIMIT = 8192;

  reg clk;
  reg [IN_W-1:0] stimulus;
  reg [OUT_W-1:0] expected;
  reg [IN_W-1:0] next_stimulus;
  reg [OUT_W-1:0] next_expected;

  // inputs, in the order of the recording
  wire rst_n;
  wire pkt_valid;
  wire [PKT_W-1:0] pkt;
  wire [13:0] watermark;
  wire cell_valid;
  wire [CELL_W-1:0] cell_offer;
  wire rec_valid;
  wire [REC_W-1:0] rec;
  wire [TAG_W-1:0] rec_tag;
  wire ctrl_valid;
  wire [CTRL_W-1:0] ctrl;
  wire ctrl_second_valid;
  wire [CTRL_W-1:0] ctrl_second;
  wire [POP_W-1:0] pop_count;
  wire [FREED_W-1:0] freed_cells;
  wire [FREED_W-1:0] freed_total;
  wire pop_valid;
  wire [CHANNEL_W-1:0] pop_channel;
  assign {rst_n, pkt_valid, pkt, watermark, cell_valid, cell_offer, rec_valid, rec, rec_tag, ctrl_valid,
          ctrl, ctrl_second_valid, ctrl_second, pop_count, freed_cells, freed_total, pop_valid,
          pop_channel} = stimulus;

  // outputs of the netlist
  wire init_done;
  wire dec_valid;
  wire [DEC_W-1:0] dec;
  wire dlv_valid;
  wire [DLV_W-1:0] dlv;
  wire cnt_valid;
  wire [CNT_W-1:0] cnt;
  wire status_valid;
  wire [STATUS_W-1:0] status;
  wire halt_valid;
  wire [CHANNEL_W-1:0] halt_channel;
  wire cell_take;
  wire rec_take;
  wire ctrl_take;
  wire ctrl_second_take;
  wire gap_rd_valid;
  wire [CHANNEL_W-1:0] gap_rd_channel;
  wire gap_cmd_valid;
  wire [CMD_W-1:0] gap_cmd;
  wire hold_valid;
  wire [HOLD_W-1:0] hold;
  wire [UPDATES-1:0] upd_valid;
  wire [UPDATES*UPD_W-1:0] upd;

  // the same outputs as recorded from the rtl
  wire e_init_done;
  wire e_dec_valid;
  wire [DEC_W-1:0] e_dec;
  wire e_dlv_valid;
  wire [DLV_W-1:0] e_dlv;
  wire e_cnt_valid;
  wire [CNT_W-1:0] e_cnt;
  wire e_status_valid;
  wire [STATUS_W-1:0] e_status;
  wire e_halt_valid;
  wire [CHANNEL_W-1:0] e_halt_channel;
  wire e_cell_take;
  wire e_rec_take;
  wire e_ctrl_take;
  wire e_ctrl_second_take;
  wire e_gap_rd_valid;
  wire [CHANNEL_W-1:0] e_gap_rd_channel;
  wire e_gap_cmd_valid;
  wire [CMD_W-1:0] e_gap_cmd;
  wire e_hold_valid;
  wire [HOLD_W-1:0] e_hold;
  wire [UPDATES-1:0] e_upd_valid;
  wire [UPDATES*UPD_W-1:0] e_upd;
  assign {e_init_done, e_dec_valid, e_dec, e_dlv_valid, e_dlv, e_cnt_valid, e_cnt, e_status_valid,
          e_status, e_halt_valid, e_halt_channel, e_cell_take, e_rec_take, e_ctrl_take,
          e_ctrl_second_take, e_gap_rd_valid, e_gap_rd_channel, e_gap_cmd_valid, e_gap_cmd, e_hold_valid, e_hold,
          e_upd_valid, e_upd} = expected;

  wire [13+UPDATES-1:0] controls = {init_done, dec_valid, dlv_valid, cnt_valid, status_valid,
                                    halt_valid, cell_take, rec_take, ctrl_take, ctrl_second_take,
                                    gap_rd_valid, gap_cmd_valid, hold_valid, upd_valid};
  wire [13+UPDATES-1:0] e_controls = {e_init_done, e_dec_valid, e_dlv_valid, e_cnt_valid,
                                      e_status_valid, e_halt_valid, e_cell_take, e_rec_take,
                                      e_ctrl_take, e_ctrl_second_take, e_gap_rd_valid,
                                      e_gap_cmd_valid, e_hold_valid, e_upd_valid};

  dfh_seq dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .o_init_done(init_done),
      .i_pkt_valid(pkt_valid),
      .i_pkt(pkt),
      .o_dec_valid(dec_valid),
      .o_dec(dec),
      .o_dlv_valid(dlv_valid),
      .o_dlv(dlv),
      .o_cnt_valid(cnt_valid),
      .o_cnt(cnt),
      .o_status_valid(status_valid),
      .o_status(status),
      .o_halt_valid(halt_valid),
      .o_halt_channel(halt_channel),
      .i_watermark(watermark),
      .i_cell_valid(cell_valid),
      .i_cell(cell_offer),
      .o_cell_take(cell_take),
      .i_rec_valid(rec_valid),
      .i_rec(rec),
      .i_rec_tag(rec_tag),
      .o_rec_take(rec_take),
      .i_ctrl_valid(ctrl_valid),
      .i_ctrl(ctrl),
      .o_ctrl_take(ctrl_take),
      .i_ctrl_second_valid(ctrl_second_valid),
      .i_ctrl_second(ctrl_second),
      .o_ctrl_second_take(ctrl_second_take),
      .o_gap_rd_valid(gap_rd_valid),
      .o_gap_rd_channel(gap_rd_channel),
      .i_pop_count(pop_count),
      .i_freed_cells(freed_cells),
      .i_freed_total(freed_total),
      .i_pop_valid(pop_valid),
      .i_pop_channel(pop_channel),
      .o_gap_cmd_valid(gap_cmd_valid),
      .o_gap_cmd(gap_cmd),
      .o_hold_valid(hold_valid),
      .o_hold(hold),
      .o_gap_upd_valid(upd_valid),
      .o_gap_upd(upd)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  integer file;
  integer line;
  integer cycle;
  integer errors;
  integer compared;
  integer index;
  reg armed;
  reg released;
  reg was_reset;

  task report_error;
    input [8*48-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 10) $display("error: cycle %0d line %0d: %0s", cycle, line, what);
    end
  endtask

  // one cycle: inputs at the falling edge, outputs read 1 ns ahead of the rising edge
  task step;
    begin
      @(negedge clk);
      stimulus = next_stimulus;
      expected = next_expected;
      #4;
      cycle = cycle + 1;
      if (cycle % 500 == 0) begin
        $display("cycle %0d", cycle);
        $fflush;
      end
    end
  endtask

  task check_known;
    begin
      if (^controls === 1'bx) report_error("control output unknown");
    end
  endtask

  task check_outputs;
    begin
      compared = compared + 1;
      if (controls !== e_controls) report_error("control outputs differ");
      if (dec_valid && (dec !== e_dec)) report_error("o_dec differs");
      if (dlv_valid && (dlv !== e_dlv)) report_error("o_dlv differs");
      if (cnt_valid && (cnt !== e_cnt)) report_error("o_cnt differs");
      if (status_valid && (status !== e_status)) report_error("o_status differs");
      if (halt_valid && (halt_channel !== e_halt_channel)) report_error("o_halt_channel differs");
      if (gap_rd_valid && (gap_rd_channel !== e_gap_rd_channel))
        report_error("o_gap_rd_channel differs");
      if (gap_cmd_valid && (gap_cmd !== e_gap_cmd)) report_error("o_gap_cmd differs");
      if (hold_valid && (hold !== e_hold)) report_error("o_hold differs");
      for (index = 0; index < UPDATES; index = index + 1)
        if (upd_valid[index] && (upd[index*UPD_W+:UPD_W] !== e_upd[index*UPD_W+:UPD_W]))
          report_error("o_gap_upd differs");
    end
  endtask

  reg [8*512-1:0] name;

  initial begin
    errors = 0;
    compared = 0;
    cycle = 0;
    line = 0;
    if (!$value$plusargs("record=%s", name)) begin
      $display("FAIL no +record= file given");
      $finish;
    end
    file = $fopen(name, "r");
    if (file == 0) begin
      $display("FAIL cannot open %0s", name);
      $finish;
    end

    // reset from unknown flops, every input held low
    next_stimulus = {IN_W{1'b0}};
    next_expected = {OUT_W{1'b0}};
    repeat (4) step;
    next_stimulus[IN_W-1] = 1'b1;
    step;
    check_known;
    if (errors) $display("error: control outputs unknown in the first cycle after reset");
    while (init_done !== 1'b1 && cycle < INIT_LIMIT) begin
      step;
      check_known;
    end
    if (init_done !== 1'b1) report_error("initialization never completes");
    $display("initialization done %0d cycles after reset", cycle - 5);

    // the recorded traffic, its reset in mid-traffic and what follows
    armed = 1'b0;
    released = 1'b0;
    was_reset = 1'b0;
    while ($fscanf(file, "%h %h\n", next_stimulus, next_expected) == 2) begin
      line = line + 1;
      step;
      if (was_reset && stimulus[IN_W-1]) begin
        released = 1'b1;
        check_known;
        if (errors) $display("error: control outputs unknown in the first cycle after reset");
        $display("reset in mid-traffic ends at line %0d", line);
      end
      was_reset = !stimulus[IN_W-1] && armed;
      if (stimulus[IN_W-1]) armed = 1'b1;
      if (released) check_outputs;
    end
    $fclose(file);

    if (!released) report_error("the recording holds no reset in mid-traffic");
    if (compared < 1000) report_error("fewer than 1000 cycles compared");
    $display("%0d cycles compared after the reset in mid-traffic, %0d errors", compared, errors);
    if (errors == 0) $display("PASS tb_gls_seq");
    else $display("FAIL tb_gls_seq");
    $finish;
  end

endmodule
