module dfh_out_track
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_test_mode,

    // channel group clocks open only in cycles that write the group
    input  logic                  i_group_gating,
    output logic [NUM_GROUPS-1:0] o_group_clk_en,

    // arrivals
    input logic                 i_direct_arrive,
    input logic [CHANNEL_W-1:0] i_direct_channel,
    input logic                 i_release_arrive,
    input logic [CHANNEL_W-1:0] i_release_channel,

    // last record of an entry has left
    input logic                 i_leave,
    input logic                 i_leave_release,
    input logic [CHANNEL_W-1:0] i_leave_channel,

    // what an arrival has to wait for
    output logic                      o_direct_after_pop,
    output logic [DIRECT_COUNT_W-1:0] o_release_older_direct,

    // popped elements counted for the channel of each class queue head
    input  logic [NUM_CLASSES-1:0][CHANNEL_W-1:0] i_head_channel,
    output logic [NUM_CLASSES-1:0]                o_head_popped,

    output logic [NUM_CHANNELS-1:0] o_direct_busy
);

  logic [NUM_CHANNELS-1:0][DIRECT_COUNT_W-1:0] direct_count_r;
  logic [NUM_CHANNELS-1:0][POPPED_COUNT_W-1:0] popped_count_r;
  logic [NUM_CHANNELS-1:0] popped_busy_r;
  logic [NUM_CHANNELS-1:0][DIRECT_COUNT_W-1:0] direct_count_nxt;
  logic [NUM_CHANNELS-1:0][POPPED_COUNT_W-1:0] popped_count_nxt;
  logic [NUM_CHANNELS-1:0] popped_busy_nxt;
  logic [NUM_GROUPS-1:0] group_write;
  logic [NUM_GROUPS-1:0] group_write_r;
  logic [NUM_GROUPS-1:0] group_clk;

  // updates of the previous cycle
  logic arrive_r;
  logic [CHANNEL_W-1:0] arrive_channel_r;
  logic release_r;
  logic [CHANNEL_W-1:0] release_channel_r;
  logic leave_r;
  logic leave_release_r;
  logic [CHANNEL_W-1:0] leave_channel_r;

  logic direct_leave;
  logic pending_direct_leave;
  logic pending_release_leave;
  logic [NUM_CHANNELS-1:0] direct_up;
  logic [NUM_CHANNELS-1:0] direct_down;
  logic [NUM_CHANNELS-1:0] popped_up;
  logic [NUM_CHANNELS-1:0] popped_down;
  logic [DIRECT_COUNT_W-1:0] release_older;

  // direct-busy flags, a cycle ahead of the counts
  logic [NUM_CHANNELS-1:0] direct_busy_r;
  logic [NUM_CHANNELS-1:0] direct_busy_nxt;
  logic [NUM_CHANNELS-1:0] direct_up_now;
  logic [NUM_CHANNELS-1:0] direct_down_now;

  assign direct_leave = i_leave && !i_leave_release;

  // Updates are registered and applied a cycle later, so that the group gate enables come
  // straight from flops. The reads below take the next state and so see them at once.
  always_comb begin
    group_write = '0;
    if (i_direct_arrive) group_write[i_direct_channel[CHANNEL_W-1-:GROUP_W]] = 1'b1;
    if (i_release_arrive) group_write[i_release_channel[CHANNEL_W-1-:GROUP_W]] = 1'b1;
    if (i_leave) group_write[i_leave_channel[CHANNEL_W-1-:GROUP_W]] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrive_r      <= 1'b0;
      release_r     <= 1'b0;
      leave_r       <= 1'b0;
      group_write_r <= '0;
    end else begin
      arrive_r      <= i_direct_arrive;
      release_r     <= i_release_arrive;
      leave_r       <= i_leave;
      group_write_r <= group_write;
    end
  end

  always_ff @(posedge i_clk) begin
    arrive_channel_r  <= i_direct_channel;
    release_channel_r <= i_release_channel;
    leave_release_r   <= i_leave_release;
    leave_channel_r   <= i_leave_channel;
  end

  // decoded updates
  assign pending_direct_leave  = leave_r && !leave_release_r;
  assign pending_release_leave = leave_r && leave_release_r;

  always_comb begin
    direct_up = '0;
    direct_down = '0;
    popped_up = '0;
    popped_down = '0;
    direct_up[arrive_channel_r] = arrive_r;
    direct_down[leave_channel_r] = pending_direct_leave;
    popped_up[release_channel_r] = release_r;
    popped_down[leave_channel_r] = pending_release_leave;
  end

  // The counts are linear feedback sequences, so a channel steps its count by moving bits
  // instead of carrying. An arrival and a leave of one channel in one cycle cancel.
  always_comb begin
    direct_count_nxt = direct_count_r;
    popped_count_nxt = popped_count_r;
    popped_busy_nxt  = popped_busy_r;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (direct_up[ch] && !direct_down[ch]) begin
        direct_count_nxt[ch] = direct_step_up(direct_count_r[ch]);
      end else if (!direct_up[ch] && direct_down[ch]) begin
        direct_count_nxt[ch] = direct_step_down(direct_count_r[ch]);
      end
      if (popped_up[ch] && !popped_down[ch]) begin
        popped_count_nxt[ch] = popped_step_up(popped_count_r[ch]);
        popped_busy_nxt[ch]  = 1'b1;
      end else if (!popped_up[ch] && popped_down[ch]) begin
        popped_count_nxt[ch] = popped_step_down(popped_count_r[ch]);
        popped_busy_nxt[ch]  = (popped_count_r[ch] != POPPED_ONE);
      end
    end
  end

  // The direct-busy flags run on the unit clock and take each arrival and leave in its own
  // cycle, so o_direct_busy comes from flops and no decode sits between them and dfh_gap. A flag
  // always equals what the counts' next state gives for its channel.
  always_comb begin
    direct_up_now = '0;
    direct_down_now = '0;
    direct_up_now[i_direct_channel] = i_direct_arrive;
    direct_down_now[i_leave_channel] = direct_leave;
    direct_busy_nxt = direct_busy_r;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (direct_up_now[ch] && !direct_down_now[ch]) begin
        direct_busy_nxt[ch] = 1'b1;
      end else if (!direct_up_now[ch] && direct_down_now[ch]) begin
        direct_busy_nxt[ch] = (direct_count_nxt[ch] != DIRECT_ONE);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      direct_busy_r <= '0;
    end else begin
      direct_busy_r <= direct_busy_nxt;
    end
  end

  localparam int GROUP_STATE_W = CHANNELS_PER_GROUP * (DIRECT_COUNT_W + POPPED_COUNT_W + 1);

  logic [NUM_GROUPS-1:0][GROUP_STATE_W-1:0] group_state_nxt;
  logic [NUM_GROUPS-1:0][GROUP_STATE_W-1:0] group_state_r;

  dfh_group_gate #(
      .GROUPS (NUM_GROUPS),
      .STATE_W(GROUP_STATE_W)
  ) u_group_gate (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_test_mode(i_test_mode),
      .i_gating   (i_group_gating),
      .i_write    (group_write_r),
      .o_clk_en   (o_group_clk_en),
      .o_clk      (group_clk),
      .i_state_nxt(group_state_nxt),
      .i_state_r  (group_state_r)
  );

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_group
    localparam int BASE = group * CHANNELS_PER_GROUP;

    logic [CHANNELS_PER_GROUP-1:0][DIRECT_COUNT_W-1:0] direct_count_group_r;
    logic [CHANNELS_PER_GROUP-1:0][POPPED_COUNT_W-1:0] popped_count_group_r;
    logic [CHANNELS_PER_GROUP-1:0] popped_busy_group_r;

    always_ff @(posedge group_clk[group]) begin
      if (!i_rst_n) begin
        direct_count_group_r <= {CHANNELS_PER_GROUP{DIRECT_ZERO}};
        popped_count_group_r <= {CHANNELS_PER_GROUP{POPPED_ZERO}};
        popped_busy_group_r  <= '0;
      end else begin
        direct_count_group_r <= direct_count_nxt[BASE+:CHANNELS_PER_GROUP];
        popped_count_group_r <= popped_count_nxt[BASE+:CHANNELS_PER_GROUP];
        popped_busy_group_r  <= popped_busy_nxt[BASE+:CHANNELS_PER_GROUP];
      end
    end

    assign direct_count_r[BASE+:CHANNELS_PER_GROUP] = direct_count_group_r;
    assign popped_count_r[BASE+:CHANNELS_PER_GROUP] = popped_count_group_r;
    assign popped_busy_r[BASE+:CHANNELS_PER_GROUP] = popped_busy_group_r;

    assign group_state_nxt[group] = {
      direct_count_nxt[BASE+:CHANNELS_PER_GROUP],
      popped_count_nxt[BASE+:CHANNELS_PER_GROUP],
      popped_busy_nxt[BASE+:CHANNELS_PER_GROUP]
    };
    assign group_state_r[group] = {
      direct_count_r[BASE+:CHANNELS_PER_GROUP],
      popped_count_r[BASE+:CHANNELS_PER_GROUP],
      popped_busy_r[BASE+:CHANNELS_PER_GROUP]
    };
  end

  // the head and arrival checks read one flag per channel instead of the counts
  assign release_older = direct_count_nxt[i_release_channel];
  assign o_direct_after_pop = popped_busy_nxt[i_direct_channel]
      || (i_release_arrive && (i_release_channel == i_direct_channel));
  assign o_release_older_direct = (direct_leave && (i_leave_channel == i_release_channel))
      ? direct_step_down(
      release_older
  ) : release_older;

  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      o_head_popped[c] = popped_busy_nxt[i_head_channel[c]];
    end
  end

  assign o_direct_busy = direct_busy_r;

`ifndef SYNTHESIS
  property p_direct_leave_counted;
    @(posedge i_clk) disable iff (!i_rst_n)
        pending_direct_leave |-> (direct_count_r[leave_channel_r] != DIRECT_ZERO);
  endproperty
  a_direct_leave_counted :
  assert property (p_direct_leave_counted);

  property p_release_leave_counted;
    @(posedge i_clk) disable iff (!i_rst_n)
        pending_release_leave |-> (popped_count_r[leave_channel_r] != POPPED_ZERO);
  endproperty
  a_release_leave_counted :
  assert property (p_release_leave_counted);

  property p_direct_count_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
        arrive_r |-> (direct_count_r[arrive_channel_r] != DIRECT_LAST);
  endproperty
  a_direct_count_fits :
  assert property (p_direct_count_fits);

  property p_popped_count_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
        release_r |-> (popped_count_r[release_channel_r] != POPPED_LAST);
  endproperty
  a_popped_count_fits :
  assert property (p_popped_count_fits);

  property p_busy_flags;
    @(posedge i_clk) disable iff (!i_rst_n)
        (popped_busy_r[leave_channel_r] == (popped_count_r[leave_channel_r] != POPPED_ZERO))
        && (direct_busy_r[leave_channel_r] == (direct_count_nxt[leave_channel_r] != DIRECT_ZERO))
        && (direct_busy_r[arrive_channel_r] == (direct_count_nxt[arrive_channel_r] != DIRECT_ZERO));
  endproperty
  a_busy_flags :
  assert property (p_busy_flags);

  // group enables come from flops and cover every write
  property p_group_written;
    @(posedge i_clk) disable iff (!i_rst_n)
        (!arrive_r || group_write_r[arrive_channel_r[CHANNEL_W-1-:GROUP_W]])
        && (!release_r || group_write_r[release_channel_r[CHANNEL_W-1-:GROUP_W]])
        && (!leave_r || group_write_r[leave_channel_r[CHANNEL_W-1-:GROUP_W]]);
  endproperty
  a_group_written :
  assert property (p_group_written);
`endif

endmodule
