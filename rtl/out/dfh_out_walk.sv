module dfh_out_walk
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // selected entries, in service order
    input  logic        i_entry_valid,
    input  walk_entry_t i_entry,
    output logic        o_entry_pop,

    // row window
    input logic [WINDOW_ROWS-1:0][ROW_W-1:0] i_window,
    input logic [ROW_INDEX_W-1:0]            i_wr_row,
    input logic [ROW_INDEX_W-1:0]            i_release_row,
    input logic                              i_window_full,

    // commands to the beat builder
    output logic     o_cmd_valid,
    output out_cmd_t o_cmd,
    input  logic     i_cmd_ready,
    input  logic     i_cmd_empty
);

  // entry fields kept for its records
  logic busy_r;
  logic packet_r;
  logic [CHANNEL_W-1:0] channel_r;
  logic [7:0] line_port_r;
  logic [7:0] flags_r;
  logic [7:0] lost_flags_r;
  logic [TIME_W-1:0] timestamp_r;
  logic [SEQ_W-1:0] back_r;
  logic [SEQ_W-1:0] lost_count_r;
  logic dest_stream_r;
  logic dest_ring_r;
  logic [RING_W-1:0] ring_r;
  logic [CLASS_W-1:0] class_r;
  logic release_r;

  // items still to send
  logic start_pending_r;
  logic lost_pending_r;
  logic body_pending_r;
  logic free_pending_r;
  logic quiesce_pending_r;

  // walk state
  logic per_message_r;
  logic two_bytes_r;
  logic big_endian_r;
  logic [7:0] adder_r;
  logic [MIN_LEN_W-1:0] min_len_r;
  logic [LEN_W-1:0] payload_len_r;
  logic [LEN_W-1:0] remaining_r;
  logic [REL_OFFSET_W-1:0] field_last_byte_r;
  logic [WINDOW_ADDR_W-1:0] field_addr_r;
  logic [BYTE_INDEX_W-1:0] start_r;
  logic [ROW_INDEX_W-1:0] base_r;
  logic [ROW_INDEX_W-1:0] free_row_r;
  logic [ROW_INDEX_W-1:0] next_base_r;
  logic [WALK_COUNT_W-1:0] found_r;
  logic [COUNT_W-1:0] head_skip_r;
  logic [WALK_COUNT_W-1:0] left_r;
  logic [SEQ_W-1:0] seq_r;
  logic [WALK_COUNT_W-1:0] index_r;

  // entry decode
  // the tag is checked where the rows are read
  /* verilator lint_off UNUSEDSIGNAL */
  dlv_entry_t entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic entry_packet;
  logic entry_marker;
  logic entry_quiesce;
  logic entry_start;
  logic entry_lost;
  logic entry_body;
  logic entry_free;
  logic entry_empty;
  logic [1:0] entry_field_bytes;
  logic [PACKET_ROWS_W-1:0] entry_rows;
  logic [8:0] entry_field_offset;
  logic [LEN_W:0] entry_remaining;

  // walk step
  logic [WINDOW_BYTES_TOTAL-1:0][7:0] window_bytes;
  logic [WINDOW_ADDR_W:0][8*WINDOW_BYTES_TOTAL-1:0] field_rotated;
  logic [7:0] field_first;
  logic [7:0] field_second;
  logic [15:0] field_value;
  logic [WALK_LEN_W-1:0] msg_len;
  logic field_beyond;
  logic [ROW_INDEX_W-1:0] rows_arrived;
  logic [ROW_INDEX_W-1:0] field_row_ahead;
  logic field_arrived;
  logic bad_len;
  logic found;
  logic malformed;
  logic emit;
  logic skip;
  logic last_msg;
  logic stuck;

  // command choice
  typedef enum logic [2:0] {
    ITEM_NONE,
    ITEM_START,
    ITEM_LOST,
    ITEM_MESSAGE,
    ITEM_BAD_WALK,
    ITEM_UNBLOCK,
    ITEM_FREE,
    ITEM_QUIESCE_TOKEN
  } walk_item_e;

  walk_item_e item;
  logic item_end;
  logic push;
  logic finish;
  logic take;
  logic advance;

  assign entry = i_entry.entry;
  assign entry_packet = (entry.kind == ITEM_PACKET);
  assign entry_marker = (entry.kind == ITEM_MARKER);
  assign entry_quiesce = (entry.kind == ITEM_QUIESCE);
  assign entry_start = (entry_packet || entry_marker) && entry.session_start;
  assign entry_lost = entry_packet ? (entry.lost_before != '0) : (entry_marker && (entry.count != '0));
  assign entry_body = entry_packet && (entry.count != '0);
  assign entry_free = entry_packet && (entry.count == '0);
  assign entry_empty = !(entry_start || entry_lost || entry_body || entry_free || entry_quiesce);
  assign entry_field_bytes = (entry.framing.len_width == FIELD_1_BYTE) ? 2'd1 : 2'd2;
  assign entry_rows = PACKET_ROWS_W'((entry.payload_len + LEN_W'(ROW_BYTES - 1)) >> 6);
  assign entry_field_offset = 9'(entry.framing.first_msg_offset) + 9'(entry.framing.len_offset);
  assign entry_remaining = {1'b0, entry.payload_len} - (LEN_W + 1)'(entry.framing.first_msg_offset);

  // length field bytes from the window, rotated to the field in steps of 256 bytes down to one,
  // which reads the two bytes for little more than the cost of one
  assign window_bytes = i_window;
  always_comb begin
    field_rotated[WINDOW_ADDR_W] = window_bytes;
    for (int level = WINDOW_ADDR_W - 1; level >= 0; level--) begin
      field_rotated[level] = field_addr_r[level] ? ((field_rotated[level+1] >> (8 << level))
          | (field_rotated[level+1] << (8 * WINDOW_BYTES_TOTAL - (8 << level))))
          : field_rotated[level+1];
    end
  end

  assign field_first  = field_rotated[0][7:0];
  assign field_second = field_rotated[0][15:8];

  always_comb begin
    if (!two_bytes_r) begin
      field_value = {8'd0, field_first};
    end else if (big_endian_r) begin
      field_value = {field_first, field_second};
    end else begin
      field_value = {field_second, field_first};
    end
  end

  // one message per cycle
  assign msg_len = per_message_r ? WALK_LEN_W'(field_value) + WALK_LEN_W'(adder_r) : WALK_LEN_W'(remaining_r);
  assign field_beyond = per_message_r ? (field_last_byte_r >= REL_OFFSET_W'(payload_len_r)) : (remaining_r == '0);
  // the reader can still be behind the packet start, so the distance is signed
  assign rows_arrived = i_wr_row - base_r;
  assign field_row_ahead = ROW_INDEX_W'(field_last_byte_r[REL_OFFSET_W-1:6]) - rows_arrived;
  assign field_arrived = !per_message_r || field_row_ahead[ROW_INDEX_W-1];
  assign bad_len = per_message_r
      && ((msg_len < WALK_LEN_W'(min_len_r)) || (msg_len > WALK_LEN_W'(remaining_r)));
  assign found = !field_beyond && field_arrived && !bad_len;
  assign malformed = field_beyond || (field_arrived && bad_len);
  assign emit = found && (found_r >= WALK_COUNT_W'(head_skip_r));
  assign skip = found && !emit;
  assign last_msg = (left_r == WALK_COUNT_W'(1));

  // the window is full of rows that the walk has passed over, so they are freed ahead of the beats
  assign stuck = per_message_r && !field_beyond && !field_arrived && i_window_full && i_cmd_empty
      && (i_release_row != start_r[BYTE_INDEX_W-1:6]);

  always_comb begin
    item = ITEM_NONE;
    item_end = 1'b0;
    if (busy_r) begin
      if (quiesce_pending_r) begin
        item = ITEM_QUIESCE_TOKEN;
        item_end = 1'b1;
      end else if (start_pending_r) begin
        item = ITEM_START;
        item_end = !lost_pending_r && !body_pending_r && !free_pending_r;
      end else if (lost_pending_r) begin
        item = ITEM_LOST;
        item_end = !body_pending_r && !free_pending_r;
      end else if (body_pending_r) begin
        if (emit) begin
          item = ITEM_MESSAGE;
          item_end = last_msg;
        end else if (malformed) begin
          item = ITEM_BAD_WALK;
          item_end = 1'b1;
        end else if (stuck) begin
          item = ITEM_UNBLOCK;
        end
      end else if (free_pending_r) begin
        item = ITEM_FREE;
        item_end = 1'b1;
      end
    end
  end

  // command
  always_comb begin
    o_cmd = '0;
    o_cmd.record.channel = 16'(channel_r);
    o_cmd.record.line_port = line_port_r;
    o_cmd.record.timestamp = timestamp_r;
    o_cmd.start = start_r;
    o_cmd.free_valid = (item_end && packet_r) || (item == ITEM_UNBLOCK);
    o_cmd.free_row = item_end ? free_row_r : start_r[BYTE_INDEX_W-1:6];
    o_cmd.record.seq = seq_r;
    o_cmd.seq_back = back_r;
    o_cmd.entry_end = item_end;
    o_cmd.from_release = release_r;
    o_cmd.dest_stream = dest_stream_r;
    o_cmd.dest_ring = dest_ring_r;
    o_cmd.ring = ring_r;
    o_cmd.class_id = class_r;
    case (item)
      ITEM_START: begin
        o_cmd.kind = CMD_RECORD;
        o_cmd.record.rec_type = REC_SESSION_START;
        o_cmd.seq_subtract = 1'b1;
      end
      ITEM_LOST: begin
        o_cmd.kind = CMD_RECORD;
        o_cmd.record.rec_type = REC_LOST;
        o_cmd.record.flags = lost_flags_r;
        o_cmd.seq_subtract = 1'b1;
        o_cmd.record.count = lost_count_r;
      end
      ITEM_MESSAGE: begin
        o_cmd.kind = CMD_MESSAGE;
        o_cmd.record.rec_type = REC_MESSAGE;
        o_cmd.record.flags = flags_r;
        o_cmd.record.msg_len = msg_len[MSG_LEN_W-1:0];
        o_cmd.seq_index = index_r;
        o_cmd.record.count = SEQ_W'(1);
      end
      ITEM_BAD_WALK: begin
        o_cmd.kind = CMD_RECORD;
        o_cmd.record.rec_type = REC_LOST;
        o_cmd.record.flags = 8'(1 << FLAG_MALFORMED);
        o_cmd.seq_index = index_r;
        o_cmd.record.count = SEQ_W'(left_r);
      end
      ITEM_QUIESCE_TOKEN: begin
        o_cmd.kind = CMD_QUIESCE;
      end
      default: begin
        o_cmd.kind = CMD_FREE;
      end
    endcase
  end

  assign o_cmd_valid = (item != ITEM_NONE);
  assign push = o_cmd_valid && i_cmd_ready;
  assign finish = push && item_end;
  assign advance = skip || (push && (item == ITEM_MESSAGE));
  assign take = i_entry_valid && (!busy_r || finish);
  assign o_entry_pop = take;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r            <= 1'b0;
      start_pending_r   <= 1'b0;
      lost_pending_r    <= 1'b0;
      body_pending_r    <= 1'b0;
      free_pending_r    <= 1'b0;
      quiesce_pending_r <= 1'b0;
      next_base_r       <= '0;
    end else begin
      if (finish) begin
        busy_r <= 1'b0;
      end
      if (push) begin
        case (item)
          ITEM_START:         start_pending_r <= 1'b0;
          ITEM_LOST:          lost_pending_r <= 1'b0;
          ITEM_MESSAGE:       body_pending_r <= !last_msg;
          ITEM_BAD_WALK:      body_pending_r <= 1'b0;
          ITEM_FREE:          free_pending_r <= 1'b0;
          ITEM_QUIESCE_TOKEN: quiesce_pending_r <= 1'b0;
          default:            ;
        endcase
      end
      if (take) begin
        busy_r            <= 1'b1;
        start_pending_r   <= entry_start;
        lost_pending_r    <= entry_lost;
        body_pending_r    <= entry_body;
        free_pending_r    <= entry_free || entry_empty;
        quiesce_pending_r <= entry_quiesce;
        if (entry_packet) begin
          next_base_r <= next_base_r + ROW_INDEX_W'(entry_rows);
        end
      end
    end
  end

  // entry fields and walk position
  always_ff @(posedge i_clk) begin
    if (take) begin
      packet_r      <= entry_packet;
      channel_r     <= entry.channel;
      line_port_r   <= {3'd0, entry.port, entry.line};
      flags_r       <= entry.flags;
      timestamp_r   <= entry.timestamp;
      dest_stream_r <= entry.dest_stream;
      dest_ring_r   <= entry.dest_ring;
      ring_r        <= entry.ring;
      class_r       <= entry.class_id;
      release_r     <= i_entry.from_release;
      seq_r         <= entry.seq;
      if (entry_packet) begin
        back_r       <= entry.lost_before;
        lost_count_r <= entry.lost_before;
        lost_flags_r <= entry.lost_flags;
      end else begin
        back_r       <= '0;
        lost_count_r <= entry.count;
        lost_flags_r <= entry.flags;
      end
      per_message_r <= entry.framing.per_message;
      two_bytes_r <= (entry_field_bytes == 2'd2);
      big_endian_r <= entry.framing.len_big_endian;
      adder_r <= entry.framing.len_adder;
      min_len_r <= MIN_LEN_W'(entry.framing.len_offset) + MIN_LEN_W'(entry_field_bytes);
      payload_len_r <= entry.payload_len;
      remaining_r <= entry_remaining[LEN_W] ? '0 : entry_remaining[LEN_W-1:0];
      field_last_byte_r <= REL_OFFSET_W'(entry_field_offset) + REL_OFFSET_W'(entry_field_bytes) - 1'b1;
      field_addr_r <= {next_base_r[WINDOW_SLOT_W-1:0], 6'd0} + entry_field_offset;
      start_r <= {next_base_r, 6'd0} + BYTE_INDEX_W'(entry.framing.first_msg_offset);
      base_r <= next_base_r;
      free_row_r <= next_base_r + ROW_INDEX_W'(entry_rows);
      found_r <= '0;
      head_skip_r <= entry.head_skip;
      left_r <= WALK_COUNT_W'(entry.count);
      index_r <= '0;
    end else begin
      if (advance) begin
        remaining_r       <= remaining_r - LEN_W'(msg_len);
        field_last_byte_r <= field_last_byte_r + REL_OFFSET_W'(msg_len);
        field_addr_r      <= field_addr_r + WINDOW_ADDR_W'(msg_len);
        start_r           <= start_r + BYTE_INDEX_W'(msg_len);
        found_r           <= found_r + 1'b1;
      end
      if (push && (item == ITEM_MESSAGE)) begin
        index_r <= index_r + 1'b1;
        left_r  <= left_r - 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  property p_no_reserved_kind;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> (entry.kind != ITEM_RESERVED);
  endproperty
  a_no_reserved_kind :
  assert property (p_no_reserved_kind);

  property p_walk_count_fits;
    @(posedge i_clk) disable iff (!i_rst_n)
        (take && entry_packet) |-> (entry.count < SEQ_W'(1 << COUNT_W));
  endproperty
  a_walk_count_fits :
  assert property (p_walk_count_fits);

  property p_length_width;
    @(posedge i_clk) disable iff (!i_rst_n) (take && entry_packet && entry.framing.per_message)
        |-> (entry.framing.len_width inside {FIELD_1_BYTE, FIELD_2_BYTES});
  endproperty
  a_length_width :
  assert property (p_length_width);

  property p_cmd_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_cmd_valid && !i_cmd_ready && (item != ITEM_UNBLOCK))
        |=> o_cmd_valid;
  endproperty
  a_cmd_held :
  assert property (p_cmd_held);
`endif

endmodule
