module dfh_dma
  import dfh_pkg::*;
  import dfh_dma_pkg::*;
#(
    parameter int CYCLES_PER_US = 384
) (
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

    // a quiesce passes once every beat taken before it has been written or dropped
    input  logic                 i_quiesce_valid,
    input  logic [CHANNEL_W-1:0] i_quiesce_channel,
    output logic                 o_quiesced_valid,
    output logic [CHANNEL_W-1:0] o_quiesced_channel,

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
    input  logic [           1:0] i_axi_bresp,

    // power management
    output logic o_busy
);

  localparam int INFLIGHT_W = 9;

  // ring life cycle
  logic [NUM_RINGS-1:0] enabled_r;
  logic [NUM_RINGS-1:0] enabled;
  logic [NUM_RINGS-1:0] restart;
  logic [NUM_RINGS-1:0] active;
  logic [NUM_RINGS-1:0] drained;
  logic [NUM_RINGS-1:0] enabled_nxt;
  logic [NUM_RINGS-1:0][INFLIGHT_W-1:0] inflight_r;
  logic [NUM_RINGS-1:0] stopped_r;
  logic [NUM_RINGS-1:0][GEN_W-1:0] gen_r;
  logic write_error_r;
  logic error_valid;
  logic [RING_W-1:0] error_ring;

  // a ring restarts only once nothing of its last enable is in flight, so an entry in
  // flight is never more than one generation behind its ring
  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      drained[r] = (inflight_r[r] == '0);
      restart[r] = i_ring_cfg[r].enable && !enabled_r[r] && drained[r];
      enabled[r] = i_ring_cfg[r].enable && enabled_r[r];
      active[r] = enabled[r] && !stopped_r[r];
      enabled_nxt[r] = i_ring_cfg[r].enable && (enabled_r[r] || drained[r]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enabled_r     <= '0;
      stopped_r     <= '0;
      gen_r         <= '0;
      write_error_r <= 1'b0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        enabled_r[r] <= enabled_nxt[r];
        if (restart[r]) begin
          stopped_r[r] <= 1'b0;
          gen_r[r]     <= gen_r[r] + 1'b1;
        end else if (error_valid && (error_ring == RING_W'(r))) begin
          stopped_r[r] <= 1'b1;
        end
      end
      write_error_r <= error_valid;
    end
  end

  assign o_write_error = write_error_r;

  // admission
  logic [1:0] row_valid;
  logic [1:0][OUT_DATA_W-1:0] row_data;
  row_meta_t [1:0] row_meta;
  logic [STAGE_PTR_W-1:0] stage_free;
  logic [NUM_RINGS-1:0][31:0] dropped;
  logic admit_busy;

  dfh_dma_admit u_admit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_beat_valid  (i_beat_valid),
      .o_beat_ready  (o_beat_ready),
      .i_beat        (i_beat),
      .i_ring_cfg    (i_ring_cfg),
      .i_ring_active (active),
      .i_ring_restart(restart),
      .i_ring_gen    (gen_r),
      .i_stage_free  (stage_free),
      .o_row_valid   (row_valid),
      .o_row_data    (row_data),
      .o_row_meta    (row_meta),
      .o_dropped     (dropped),
      .o_busy        (admit_busy)
  );

  // staging
  logic burst_valid;
  logic burst_pop;
  burst_t burst;
  logic data_valid;
  logic data_pop;
  logic [AXI_DATA_W-1:0] data;
  logic stage_busy;

  dfh_dma_stage u_stage (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_row_valid  (row_valid),
      .i_row_data   (row_data),
      .i_row_meta   (row_meta),
      .o_free       (stage_free),
      .o_burst_valid(burst_valid),
      .i_burst_pop  (burst_pop),
      .o_burst      (burst),
      .o_data_valid (data_valid),
      .i_data_pop   (data_pop),
      .o_data       (data),
      .o_busy       (stage_busy)
  );

  // host writes
  logic [NUM_RINGS-1:0][31:0] producer;
  logic issue_valid;
  logic [RING_W-1:0] issue_ring;
  logic retire_valid;
  logic [RING_W-1:0] retire_ring;
  logic done_valid;
  logic [RING_W-1:0] done_ring;
  logic [ITEMS_W-1:0] done_records;
  logic axi_busy;

  dfh_dma_axi u_axi (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_burst_valid (burst_valid),
      .o_burst_pop   (burst_pop),
      .i_burst       (burst),
      .i_data_valid  (data_valid),
      .o_data_pop    (data_pop),
      .i_data        (data),
      .i_ring_cfg    (i_ring_cfg),
      .i_ring_enabled(enabled),
      .i_ring_restart(restart),
      .i_ring_stopped(stopped_r),
      .i_ring_gen    (gen_r),
      .o_producer    (producer),
      .o_issue_valid (issue_valid),
      .o_issue_ring  (issue_ring),
      .o_retire_valid(retire_valid),
      .o_retire_ring (retire_ring),
      .o_done_valid  (done_valid),
      .o_done_ring   (done_ring),
      .o_done_records(done_records),
      .o_error_valid (error_valid),
      .o_error_ring  (error_ring),
      .o_axi_awvalid (o_axi_awvalid),
      .i_axi_awready (i_axi_awready),
      .o_axi_awid    (o_axi_awid),
      .o_axi_awaddr  (o_axi_awaddr),
      .o_axi_awlen   (o_axi_awlen),
      .o_axi_awsize  (o_axi_awsize),
      .o_axi_awburst (o_axi_awburst),
      .o_axi_awcache (o_axi_awcache),
      .o_axi_awprot  (o_axi_awprot),
      .o_axi_wvalid  (o_axi_wvalid),
      .i_axi_wready  (i_axi_wready),
      .o_axi_wdata   (o_axi_wdata),
      .o_axi_wstrb   (o_axi_wstrb),
      .o_axi_wlast   (o_axi_wlast),
      .i_axi_bvalid  (i_axi_bvalid),
      .o_axi_bready  (o_axi_bready),
      .i_axi_bid     (i_axi_bid),
      .i_axi_bresp   (i_axi_bresp),
      .o_busy        (axi_busy)
  );

  // Rows in staging plus bursts and write-backs awaiting their response, per ring. A burst pop
  // and an issue name the same ring, because a discarded burst carries its ring on the issue
  // port too, so their change is formed once.
  logic [INFLIGHT_W-1:0] issue_change;

  assign issue_change = INFLIGHT_W'(issue_valid)
      - (burst_pop ? INFLIGHT_W'(burst.last_beat) + 1'b1 : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        inflight_r[r] <= inflight_r[r]
            + INFLIGHT_W'(row_valid[0] && (row_meta[0].ring == RING_W'(r)))
            + INFLIGHT_W'(row_valid[1] && (row_meta[1].ring == RING_W'(r)))
            + ((issue_ring == RING_W'(r)) ? issue_change : '0)
            - INFLIGHT_W'(retire_valid && (retire_ring == RING_W'(r)));
      end
    end
  end

  // quiesce reports
  logic quiesce_busy;

  dfh_dma_quiesce u_quiesce (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_quiesce_valid   (i_quiesce_valid),
      .i_quiesce_channel (i_quiesce_channel),
      .i_row_valid       (row_valid),
      .i_burst_pop       (burst_pop),
      .i_burst_last_beat (burst.last_beat),
      .i_issue_valid     (issue_valid),
      .i_retire_valid    (retire_valid),
      .o_quiesced_valid  (o_quiesced_valid),
      .o_quiesced_channel(o_quiesced_channel),
      .o_busy            (quiesce_busy)
  );

  // interrupts and status
  logic [NUM_RINGS-1:0] irq;
  logic [NUM_RINGS-1:0] irq_busy;
  logic [NUM_RINGS-1:0][IRQ_COUNT_W-1:0] irq_count;
  logic [IRQ_COUNT_W:0] done_sum;
  logic [IRQ_COUNT_W-1:0] done_count;

  // completed records of one ring per cycle, added once for all rings
  assign done_sum = {1'b0, irq_count[done_ring]} + (IRQ_COUNT_W + 1)'(done_records);

  // an acknowledgement in the same cycle restarts the count from this completion
  always_comb begin
    if (i_irq_ack[done_ring]) begin
      done_count = IRQ_COUNT_W'(done_records);
    end else if (done_sum[IRQ_COUNT_W]) begin
      done_count = '1;
    end else begin
      done_count = done_sum[IRQ_COUNT_W-1:0];
    end
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring
    dfh_dma_irq #(
        .CYCLES_PER_US(CYCLES_PER_US)
    ) u_irq (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_restart     (restart[r]),
        .i_ack         (i_irq_ack[r]),
        .i_irq_count   (i_ring_cfg[r].irq_count),
        .i_irq_time_us (i_ring_cfg[r].irq_time_us),
        .i_done_valid  (done_valid && (done_ring == RING_W'(r))),
        .i_done_records(done_records),
        .i_count_sum   (done_count),
        .o_count       (irq_count[r]),
        .o_irq         (irq[r]),
        .o_busy        (irq_busy[r])
    );

    assign o_ring_status[r].producer = producer[r];
    assign o_ring_status[r].dropped  = dropped[r];
    assign o_ring_status[r].stopped  = stopped_r[r];
    assign o_ring_status[r].irq      = irq[r];
  end

  // an enable or disable waiting to be taken counts as work, so a CONTROL write opens the clock
  assign o_busy = admit_busy || stage_busy || axi_busy || quiesce_busy || (irq_busy != '0)
      || (enabled_nxt != enabled_r) || write_error_r;

`ifndef SYNTHESIS
  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!o_busy && !i_beat_valid && !i_axi_bvalid && (i_irq_ack == '0) && !i_quiesce_valid) |=> $stable(
        {enabled_r, stopped_r, gen_r, write_error_r, inflight_r, o_ring_status, o_beat_ready}
    ) && $stable(
        {o_axi_awvalid, o_axi_wvalid, o_axi_bready, row_valid, burst_valid, data_valid, stage_free}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);

  // the quiesce report of dfh_out comes at least two cycles after the last beat offered before
  // it, which the settle time of the quiesce tracker counts on
  property p_quiesce_after_beats;
    @(posedge i_clk) disable iff (!i_rst_n) i_quiesce_valid |-> !i_beat_valid && $past(
        !i_beat_valid
    );
  endproperty
  a_quiesce_after_beats :
  assert property (p_quiesce_after_beats);

  property p_pop_issue_ring;
    @(posedge i_clk) disable iff (!i_rst_n) burst_pop |-> (issue_ring == burst.ring);
  endproperty
  a_pop_issue_ring :
  assert property (p_pop_issue_ring);

  property p_error_stops;
    @(posedge i_clk) disable iff (!i_rst_n) error_valid |-> !stopped_r[error_ring];
  endproperty
  a_error_stops :
  assert property (p_error_stops);

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_checks
    property p_restart_drained;
      @(posedge i_clk) disable iff (!i_rst_n) restart[r] |-> (inflight_r[r] == '0);
    endproperty
    a_restart_drained :
    assert property (p_restart_drained);

    // every response retires something counted
    property p_retire_counted;
      @(posedge i_clk) disable iff (!i_rst_n)
        (retire_valid && (retire_ring == RING_W'(r))) |-> (inflight_r[r] != '0);
    endproperty
    a_retire_counted :
    assert property (p_retire_counted);

    property p_inflight_bounded;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(inflight_r[r]) <= STAGE_ROWS + AXI_MAX_OUTSTANDING;
    endproperty
    a_inflight_bounded :
    assert property (p_inflight_bounded);
  end
`endif

endmodule
