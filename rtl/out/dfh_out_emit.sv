module dfh_out_emit
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // commands from the walk
    input  logic     i_cmd_valid,
    input  out_cmd_t i_cmd,
    output logic     o_cmd_pop,

    // row window
    input  logic [WINDOW_ROWS-1:0][ROW_W-1:0] i_window,
    input  logic [ROW_INDEX_W-1:0]            i_wr_row,
    output logic [ROW_INDEX_W-1:0]            o_release_row,

    // finished beats
    input  logic      [$clog2(BEAT_FIFO_DEPTH+1)-1:0] i_beat_count,
    output logic                                      o_beat_valid,
    output out_beat_t                                 o_beat
);

  localparam int BEAT_COUNT_W = $clog2(BEAT_FIFO_DEPTH + 1);
  localparam int KEEP_COUNT_W = $clog2(OUT_KEEP_W + 1);
  localparam int HALF_BEAT = OUT_KEEP_W - RECORD_BYTES;

  // position within the current message
  logic [PACKET_ROWS_W-1:0] beat_r;
  logic [BYTE_INDEX_W-1:0] window_start_r;
  logic [LEN_W-1:0] remaining_r;
  logic [BYTE_INDEX_W-1:0] end_byte_r;
  logic [ROW_INDEX_W-1:0] release_r;
  logic [ROW_INDEX_W-1:0] release_nxt;
  logic [ROW_INDEX_W-1:0] release_step;

  // coarse-shifted beat
  logic s1_valid_r;
  logic [BEAT_GRANULES-1:0][GRANULE_W-1:0] s1_granules_r;
  logic [BEAT_GRANULES*GRANULE_BYTES-1:0][7:0] s1_bytes;
  logic [2:0] s1_fine_r;
  logic s1_first_r;
  logic s1_has_record_r;
  record_t s1_record_r;
  logic s1_subtract_r;
  logic s1_carry_r;
  logic [31:0] s1_back_high_r;
  record_t s1_record;
  logic [OUT_KEEP_W-1:0] s1_keep_r;
  logic s1_last_r;
  logic s1_stream_r;
  logic s1_ring_en_r;
  logic [RING_W-1:0] s1_ring_r;
  logic [CLASS_W-1:0] s1_class_r;
  logic s1_quiesce_r;
  logic s1_entry_end_r;
  logic s1_release_r;

  logic is_message;
  logic is_output;
  logic [32:0] low_sum;
  logic first;
  logic [BYTE_INDEX_W-1:0] window_start;
  logic [LEN_W-1:0] remaining;
  logic [LEN_W-1:0] capacity;
  logic last;
  logic [BYTE_INDEX_W-1:0] end_byte;
  // only the row of the last byte matters
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BYTE_INDEX_W-1:0] beat_end;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_INDEX_W-1:0] high_row;
  logic [ROW_INDEX_W-1:0] high_row_ahead;
  logic rows_ready;
  logic credit;
  logic issue;
  logic beat;
  logic [KEEP_COUNT_W-1:0] keep_count;
  logic [OUT_KEEP_W-1:0] keep;
  logic [WINDOW_GRANULES-1:0][GRANULE_W-1:0] window_granules;
  logic [GRANULE_INDEX_W:0][WINDOW_GRANULES-1:0][GRANULE_W-1:0] rotated;
  logic [BEAT_GRANULES-1:0][GRANULE_W-1:0] granules;
  logic [GRANULE_INDEX_W-1:0] first_granule;

  // beat position
  assign is_message = (i_cmd.kind == CMD_MESSAGE);
  assign is_output = (i_cmd.kind == CMD_RECORD) || is_message;

  // the record sequence is added in two 32-bit halves, the low one as the beat issues
  assign low_sum = i_cmd.seq_subtract ? {1'b0, i_cmd.record.seq[31:0]} - {1'b0, i_cmd.seq_back[31:0]}
      : {1'b0, i_cmd.record.seq[31:0]} + 33'(i_cmd.seq_index);
  assign first = (beat_r == '0);
  assign window_start = first ? i_cmd.start - BYTE_INDEX_W'(RECORD_BYTES) : window_start_r;
  assign remaining = first ? LEN_W'(i_cmd.record.msg_len) : remaining_r;
  assign capacity = first ? LEN_W'(HALF_BEAT) : LEN_W'(OUT_KEEP_W);
  assign last = (remaining <= capacity);
  assign end_byte = first ? i_cmd.start + BYTE_INDEX_W'(i_cmd.record.msg_len) - 1'b1 : end_byte_r;
  assign beat_end = window_start + BYTE_INDEX_W'(OUT_KEEP_W - 1);
  assign high_row = last ? end_byte[BYTE_INDEX_W-1:6] : beat_end[BYTE_INDEX_W-1:6];
  assign high_row_ahead = high_row - i_wr_row;
  assign rows_ready = high_row_ahead[ROW_INDEX_W-1];

  assign credit = (BEAT_COUNT_W + 1)'(i_beat_count) + (BEAT_COUNT_W + 1)'(s1_valid_r)
      < (BEAT_COUNT_W + 1)'(BEAT_FIFO_DEPTH);

  always_comb begin
    issue = 1'b0;
    if (i_cmd_valid) begin
      case (i_cmd.kind)
        CMD_MESSAGE: issue = credit && rows_ready;
        CMD_FREE:    issue = !i_cmd.entry_end || credit;
        default:     issue = credit;
      endcase
    end
  end

  // the end of every entry passes as a beat, without destination when it carries no record
  assign beat = issue && ((i_cmd.kind != CMD_FREE) || i_cmd.entry_end);
  assign o_cmd_pop = issue && (!is_message || last);

  // bytes kept in this beat
  always_comb begin
    keep_count = KEEP_COUNT_W'(RECORD_BYTES);
    if (is_message) begin
      if (first) begin
        keep_count = last ? KEEP_COUNT_W'(RECORD_BYTES) + KEEP_COUNT_W'(remaining) : KEEP_COUNT_W'(OUT_KEEP_W);
      end else begin
        keep_count = last ? KEEP_COUNT_W'(remaining) : KEEP_COUNT_W'(OUT_KEEP_W);
      end
    end
    keep = '0;
    for (int lane = 0; lane < OUT_KEEP_W; lane++) begin
      keep[lane] = (KEEP_COUNT_W'(lane) < keep_count);
    end
  end

  // coarse shift, whole granules out of the circular window. The window is rotated in steps
  // of 32 granules down to one, so the steps share their muxes across the beat.
  assign window_granules = i_window;
  assign first_granule   = window_start[WINDOW_ADDR_W-1:3];
  always_comb begin
    rotated[GRANULE_INDEX_W] = window_granules;
    for (int level = GRANULE_INDEX_W - 1; level >= 0; level--) begin
      for (int g = 0; g < WINDOW_GRANULES; g++) begin
        rotated[level][g] = first_granule[level]
            ? rotated[level+1][(g+(1<<level))%WINDOW_GRANULES] : rotated[level+1][g];
      end
    end
    granules = rotated[0][BEAT_GRANULES-1:0];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r     <= '0;
      release_r  <= '0;
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= beat;
      if (issue && is_message) begin
        beat_r <= last ? '0 : beat_r + 1'b1;
      end
      release_r <= release_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue && is_message) begin
      window_start_r <= window_start + BYTE_INDEX_W'(OUT_KEEP_W);
      remaining_r    <= remaining - capacity;
      end_byte_r     <= end_byte;
    end
    if (beat) begin
      s1_granules_r   <= granules;
      s1_fine_r       <= window_start[2:0];
      s1_first_r      <= first;
      s1_has_record_r <= first && is_output;
      s1_record_r     <= i_cmd.record;
      s1_record_r.seq <= {i_cmd.record.seq[63:32], low_sum[31:0]};
      s1_subtract_r   <= i_cmd.seq_subtract;
      s1_carry_r      <= low_sum[32];
      s1_back_high_r  <= i_cmd.seq_back[63:32];
      s1_keep_r       <= keep;
      s1_last_r       <= !is_message || last;
      s1_stream_r     <= i_cmd.dest_stream && is_output;
      s1_ring_en_r    <= i_cmd.dest_ring && is_output;
      s1_ring_r       <= i_cmd.ring;
      s1_class_r      <= i_cmd.class_id;
      s1_quiesce_r    <= (i_cmd.kind == CMD_QUIESCE);
      s1_entry_end_r  <= i_cmd.entry_end && (!is_message || last);
      s1_release_r    <= i_cmd.from_release;
    end
  end

  // rows behind the waiting beat are done, and the last command of a packet frees all of it.
  // a first beat frees only up to its message start, because its low row can hold bytes
  // of messages that were trimmed or have left
  always_comb begin
    release_nxt = release_r;
    if (issue && i_cmd.free_valid && (!is_message || last)) begin
      release_nxt = i_cmd.free_row;
    end else if (i_cmd_valid && is_message) begin
      release_nxt = first ? i_cmd.start[BYTE_INDEX_W-1:6] : window_start[BYTE_INDEX_W-1:6];
    end
  end

  assign release_step = release_nxt - release_r;
  assign o_release_row = release_r;

  // fine shift and record merge
  assign s1_bytes = s1_granules_r;

  always_comb begin
    s1_record = s1_record_r;
    s1_record.seq[63:32] = s1_subtract_r
        ? s1_record_r.seq[63:32] - s1_back_high_r - 32'(s1_carry_r)
        : s1_record_r.seq[63:32] + 32'(s1_carry_r);
  end

  always_comb begin
    logic [OUT_DATA_W-1:0] data;
    for (int lane = 0; lane < OUT_KEEP_W; lane++) begin
      data[8*lane+:8] = s1_bytes[lane+int'(s1_fine_r)];
    end
    if (s1_first_r) begin
      data[8*RECORD_BYTES-1:0] = s1_record;
    end
    for (int lane = 0; lane < OUT_KEEP_W; lane++) begin
      if (!s1_keep_r[lane]) begin
        data[8*lane+:8] = 8'd0;
      end
    end
    o_beat = '0;
    o_beat.quiesce = s1_quiesce_r;
    o_beat.entry_end = s1_entry_end_r;
    o_beat.from_release = s1_release_r;
    o_beat.channel = s1_record_r.channel[CHANNEL_W-1:0];
    o_beat.to_stream = s1_stream_r;
    o_beat.to_ring = s1_ring_en_r;
    o_beat.class_id = s1_class_r;
    o_beat.beat.data = data;
    o_beat.beat.keep = s1_keep_r;
    o_beat.beat.last = s1_last_r;
    o_beat.beat.ring = s1_ring_r;
  end

  assign o_beat_valid = s1_valid_r && (s1_stream_r || s1_ring_en_r || s1_quiesce_r || s1_entry_end_r);

`ifndef SYNTHESIS
  // next sequence per channel, read when the record issues and written a cycle later
  logic [NUM_CHANNELS-1:0] known_r;
  logic forward_valid_r;
  logic [CHANNEL_W-1:0] forward_channel_r;
  logic [SEQ_W-1:0] forward_seq_r;
  logic [SEQ_W-1:0] stored_seq;
  logic [SEQ_W-1:0] expected_seq;
  logic [SEQ_W-1:0] following_seq;
  logic [CHANNEL_W-1:0] s1_channel;
  logic record_check;

  assign s1_channel = s1_record_r.channel[CHANNEL_W-1:0];
  // snapshot messages carry the snapshot's own sequences and stay out of the channel's order
  assign record_check = s1_valid_r && s1_has_record_r &&
      !((s1_record_r.rec_type == REC_MESSAGE) && s1_record_r.flags[FLAG_SNAPSHOT]);

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(SEQ_W),
      .LANES(1)
  ) u_next_seq (
      .i_clk     (i_clk),
      .i_wr_en   (record_check),
      .i_wr_addr (s1_channel),
      .i_wr_data (following_seq),
      .i_wr_lanes(1'b1),
      .i_rd_en   (beat && first),
      .i_rd_addr (i_cmd.record.channel[CHANNEL_W-1:0]),
      .o_rd_data (stored_seq)
  );

  assign expected_seq = (forward_valid_r && (forward_channel_r == s1_channel)) ? forward_seq_r : stored_seq;
  assign following_seq = (s1_record.rec_type == REC_SESSION_START) ? s1_record.seq
      : s1_record.seq + s1_record.count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      known_r         <= '0;
      forward_valid_r <= 1'b0;
    end else begin
      forward_valid_r <= record_check;
      if (record_check) begin
        known_r[s1_channel] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (record_check) begin
      forward_channel_r <= s1_channel;
      forward_seq_r     <= following_seq;
    end
  end

  property p_record_in_sequence;
    @(posedge i_clk) disable iff (!i_rst_n) record_check |->
        (s1_record.rec_type == REC_SESSION_START) || (known_r[s1_channel] && (s1_record.seq == expected_seq));
  endproperty
  a_record_in_sequence :
  assert property (p_record_in_sequence);

  property p_message_not_empty;
    @(posedge i_clk) disable iff (!i_rst_n) (i_cmd_valid && is_message) |-> (i_cmd.record.msg_len != '0);
  endproperty
  a_message_not_empty :
  assert property (p_message_not_empty);

  property p_release_forward;
    @(posedge i_clk) disable iff (!i_rst_n) !release_step[ROW_INDEX_W-1];
  endproperty
  a_release_forward :
  assert property (p_release_forward);
`endif

endmodule
