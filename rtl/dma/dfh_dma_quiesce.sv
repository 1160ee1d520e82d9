module dfh_dma_quiesce
  import dfh_pkg::*;
  import dfh_dma_pkg::*;
#(
    parameter int SETTLE = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // quiesce report of dfh_out, in a cycle without a beat offered
    input logic                 i_quiesce_valid,
    input logic [CHANNEL_W-1:0] i_quiesce_channel,

    // rows and bursts, in staging order
    input logic [       1:0] i_row_valid,
    input logic              i_burst_pop,
    input logic [BEAT_W-1:0] i_burst_last_beat,
    input logic              i_issue_valid,
    input logic              i_retire_valid,

    output logic                 o_quiesced_valid,
    output logic [CHANNEL_W-1:0] o_quiesced_channel,
    output logic                 o_busy
);

  localparam int MARK_W = STAGE_PTR_W + 1;

  typedef enum logic [1:0] {
    Q_IDLE     = 2'd0,
    Q_SETTLE   = 2'd1,
    Q_ROWS     = 2'd2,
    Q_RESPONSE = 2'd3
  } state_e;

  // Free-running counts. Rows leave staging in the order they entered, as bursts, and the
  // bursts written get their responses in issue order, so one mark in each count is enough.
  logic [MARK_W-1:0] rows_in_r;
  logic [MARK_W-1:0] rows_out_r;
  logic [MARK_W-1:0] issued_r;
  logic [MARK_W-1:0] retired_r;
  logic [MARK_W-1:0] mark_r;
  logic [MARK_W-1:0] rows_left;
  logic [MARK_W-1:0] responses_left;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_in_r  <= '0;
      rows_out_r <= '0;
      issued_r   <= '0;
      retired_r  <= '0;
    end else begin
      rows_in_r <= rows_in_r + MARK_W'(i_row_valid[0]) + MARK_W'(i_row_valid[1]);
      if (i_burst_pop) begin
        rows_out_r <= rows_out_r + MARK_W'(i_burst_last_beat) + 1'b1;
      end
      issued_r  <= issued_r + MARK_W'(i_issue_valid);
      retired_r <= retired_r + MARK_W'(i_retire_valid);
    end
  end

  // the sign bit tells whether a count has reached its mark
  assign rows_left = mark_r - rows_out_r;
  assign responses_left = mark_r - retired_r;

  // A beat taken before the report is in staging within SETTLE cycles of it, after the decision
  // and up to two repeats of a decision ahead of it and of its own.
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  state_e state_r;
  logic [SETTLE_W-1:0] settle_r;
  logic quiesced_r;
  logic [CHANNEL_W-1:0] channel_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= Q_IDLE;
      settle_r   <= '0;
      quiesced_r <= 1'b0;
    end else begin
      quiesced_r <= 1'b0;
      case (state_r)
        Q_IDLE: begin
          if (i_quiesce_valid) begin
            state_r  <= Q_SETTLE;
            settle_r <= SETTLE_W'(SETTLE);
          end
        end
        Q_SETTLE: begin
          if (settle_r == SETTLE_W'(1)) begin
            state_r <= Q_ROWS;
          end
          settle_r <= settle_r - 1'b1;
        end
        Q_ROWS: begin
          if (rows_left[MARK_W-1] || (rows_left == '0)) begin
            state_r <= Q_RESPONSE;
          end
        end
        default: begin
          if (responses_left[MARK_W-1] || (responses_left == '0)) begin
            state_r    <= Q_IDLE;
            quiesced_r <= 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_quiesce_valid && (state_r == Q_IDLE)) begin
      channel_r <= i_quiesce_channel;
    end
    if ((state_r == Q_SETTLE) && (settle_r == SETTLE_W'(1))) begin
      mark_r <= rows_in_r;
    end else if ((state_r == Q_ROWS) && (rows_left[MARK_W-1] || (rows_left == '0))) begin
      mark_r <= issued_r;
    end
  end

  assign o_quiesced_valid = quiesced_r;
  assign o_quiesced_channel = channel_r;
  assign o_busy = (state_r != Q_IDLE) || quiesced_r;

`ifndef SYNTHESIS
  logic [MARK_W-1:0] rows_staged;
  logic [MARK_W-1:0] responses_due;

  assign rows_staged   = rows_in_r - rows_out_r;
  assign responses_due = issued_r - retired_r;

  // one channel command runs at a time, so a second report never arrives while one waits
  property p_one_quiesce;
    @(posedge i_clk) disable iff (!i_rst_n) i_quiesce_valid |-> (state_r == Q_IDLE);
  endproperty
  a_one_quiesce :
  assert property (p_one_quiesce);

  // rows popped as bursts may have been read ahead into the data fifo, and the sign test needs the
  // distance to stay below half the count range
  property p_rows_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(rows_staged) <= STAGE_ROWS + 8;
  endproperty
  a_rows_bounded :
  assert property (p_rows_bounded);

  property p_responses_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(responses_due) <= AXI_MAX_OUTSTANDING + 1;
  endproperty
  a_responses_bounded :
  assert property (p_responses_bounded);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!o_busy && !i_quiesce_valid && (i_row_valid == '0) && !i_burst_pop && !i_issue_valid
        && !i_retire_valid) |=> $stable(
        {state_r, settle_r, quiesced_r, rows_in_r, rows_out_r, issued_r, retired_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
