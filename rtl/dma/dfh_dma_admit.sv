module dfh_dma_admit
  import dfh_pkg::*;
  import dfh_dma_pkg::*;
#(
    parameter int READY_FREE = 16,
    parameter int FLUSH_WAIT = 15
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic      i_beat_valid,
    output logic      o_beat_ready,
    input  dma_beat_t i_beat,

    input ring_cfg_t [NUM_RINGS-1:0]            i_ring_cfg,
    input logic      [NUM_RINGS-1:0]            i_ring_active,
    input logic      [NUM_RINGS-1:0]            i_ring_restart,
    input logic      [NUM_RINGS-1:0][GEN_W-1:0] i_ring_gen,

    input logic [STAGE_PTR_W-1:0] i_stage_free,

    output logic      [1:0]                 o_row_valid,
    output logic      [1:0][OUT_DATA_W-1:0] o_row_data,
    output row_meta_t [1:0]                 o_row_meta,

    output logic [NUM_RINGS-1:0][31:0] o_dropped,
    output logic                       o_busy
);

  function automatic logic fits(input logic [31:0] space, input logic [THRESHOLD_W-1:0] threshold);
    return (space[31:THRESHOLD_W] != '0) || (space[THRESHOLD_W-1:0] >= threshold);
  endfunction

  // A dropped record joins what its channel owes. A session start closes the range before it and
  // replaces a session start still owed, together with the range dropped behind that one.
  function automatic range_t grow(input range_t owed, input logic start,
                                  input logic [SEQ_W-1:0] seq, input logic [SEQ_W-1:0] end_seq);
    range_t grown;
    grown = owed;
    if (start) begin
      grown.has_start = 1'b1;
      grown.start     = seq;
      grown.has_next  = 1'b0;
    end else if (owed.has_start) begin
      grown.has_next = 1'b1;
      grown.next_end = end_seq;
      if (!owed.has_next) begin
        grown.next_first = seq;
      end
    end else begin
      grown.has_range = 1'b1;
      grown.last_end  = end_seq;
      if (!owed.has_range) begin
        grown.first = seq;
      end
    end
    return grown;
  endfunction

  // input beat
  logic ready_r;
  logic accept;
  logic in_message_r;
  logic first_beat;
  // only a few record fields are needed here
  /* verilator lint_off UNUSEDSIGNAL */
  record_t in_record;
  record_t d_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [CHANNEL_W-1:0] in_channel;
  logic [OUT_DATA_W-1:0] in_data;
  logic [OUT_KEEP_W-1:0] in_keep;
  logic [OUT_DATA_W-1:0] in_beat_data;
  logic [16:0] in_bytes;
  localparam int HALF_W = SEQ_W / 2;
  logic [SEQ_W-1:0] in_span;
  logic [HALF_W:0] in_end_low;

  logic yield_r;
  logic hold_r;

  // a decision that repeats stops the stream for that cycle
  assign o_beat_ready = ready_r && !yield_r && !hold_r;
  assign in_keep = i_beat.keep;
  assign in_beat_data = i_beat.data;
  assign accept = i_beat_valid && o_beat_ready;
  assign first_beat = !in_message_r;
  assign in_record = record_t'(i_beat.data[RECORD_BYTES*8-1:0]);
  assign in_channel = in_record.channel[CHANNEL_W-1:0];
  assign in_bytes = 17'(in_record.msg_len) + 17'(RECORD_BYTES + SLOT_BYTES - 1);
  assign in_span = (in_record.rec_type == REC_LOST) ? in_record.count : SEQ_W'(1);

  // the range end is added in two halves over two stages to keep 64-bit carries short
  assign in_end_low = select_add(in_record.seq[HALF_W-1:0], in_span[HALF_W-1:0]);

  // bytes past keep are written as zero
  always_comb begin
    for (int b = 0; b < OUT_KEEP_W; b++) begin
      in_data[b*8+:8] = in_keep[b] ? in_beat_data[b*8+:8] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_message_r <= 1'b0;
      ready_r      <= 1'b1;
    end else begin
      if (accept) begin
        in_message_r <= !i_beat.last;
      end
      ready_r <= (i_stage_free >= STAGE_PTR_W'(READY_FREE));
    end
  end

  // flush queue of channels with a dropped range
  logic queue_push;
  logic queue_push_ready;
  logic queue_valid;
  logic queue_busy;
  logic [CHANNEL_W-1:0] queue_channel;
  logic [RING_W-1:0] queue_ring;
  logic flush_go;
  logic flush_room;

  localparam int FLUSH_WAIT_W = $clog2(FLUSH_WAIT + 1);
  logic [FLUSH_WAIT_W-1:0] flush_wait_r;

  // a flush borrows the lookup port in a cycle without a first beat
  assign flush_go = queue_valid && ready_r && !(accept && first_beat) && !hold_r;

  // an unbroken run of first beats would starve the flush, so the stream yields one cycle,
  // but only to a flush whose ring has room, because a full ring must not stall the stream
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_wait_r <= '0;
      yield_r      <= 1'b0;
    end else if (!queue_valid || flush_go) begin
      flush_wait_r <= '0;
      yield_r      <= 1'b0;
    end else if (flush_wait_r == FLUSH_WAIT_W'(FLUSH_WAIT)) begin
      yield_r <= flush_room;
    end else begin
      flush_wait_r <= flush_wait_r + 1'b1;
    end
  end

  // channel lookup
  logic lookup;
  logic [CHANNEL_W-1:0] lookup_channel;
  logic [NUM_CHANNELS-1:0] range_valid_r;
  logic [NUM_CHANNELS-1:0] range_queued_r;
  range_t range_rd_data;

  assign lookup = (accept && first_beat) || flush_go;
  assign lookup_channel = flush_go ? queue_channel : in_channel;

  // decision stage registers
  logic d_valid_r;
  logic d_first_r;
  logic d_last_r;
  logic d_flush_r;
  logic d_forward_r;
  logic [RING_W-1:0] d_ring_r;
  logic [OUT_DATA_W-1:0] d_data_r;
  logic [NEED_W-1:0] d_need_r;
  logic [HALF_W-1:0] d_end_low_r;
  logic d_end_carry_r;
  logic [HALF_W-1:0] d_seq_high_r;
  logic [HALF_W-1:0] d_span_high_r;
  logic [SEQ_W-1:0] d_end;
  logic [CHANNEL_W-1:0] d_channel_r;
  logic d_flag_valid_r;
  logic d_flag_queued_r;
  range_entry_t forward_entry_r;
  logic decide;
  logic again;

  assign decide = (d_valid_r && d_first_r) || d_flush_r;
  assign d_end  = {d_seq_high_r + d_span_high_r + HALF_W'(d_end_carry_r), d_end_low_r};

  // Skid registers. The beat or flush taken in the first cycle of a repeating decision waits here
  // and enters the decision stage once that decision ends. The stream is stopped meanwhile, so
  // one entry is enough. The lookup data of the waiting item stays in the range RAM output and
  // the flag registers, because nothing else is looked up until then.
  admit_beat_t in_stage;
  admit_beat_t skid_r;
  admit_beat_t next_stage;
  logic skid_beat_r;
  logic skid_flush_r;
  logic skid_lookup_r;
  logic [CHANNEL_W-1:0] skid_channel_r;
  logic restore;

  assign restore = (skid_beat_r || skid_flush_r) && !again;

  always_comb begin
    in_stage.first     = first_beat;
    in_stage.last      = i_beat.last;
    in_stage.ring      = i_beat.ring;
    in_stage.data      = in_data;
    in_stage.need      = NEED_W'(in_bytes >> SLOT_SHIFT);
    in_stage.end_low   = in_end_low[HALF_W-1:0];
    in_stage.end_carry = in_end_low[HALF_W];
    in_stage.seq_high  = in_record.seq[SEQ_W-1:HALF_W];
    in_stage.span_high = in_span[SEQ_W-1:HALF_W];
    next_stage         = hold_r ? skid_r : in_stage;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      d_valid_r     <= 1'b0;
      d_flush_r     <= 1'b0;
      d_forward_r   <= 1'b0;
      hold_r        <= 1'b0;
      skid_beat_r   <= 1'b0;
      skid_flush_r  <= 1'b0;
      skid_lookup_r <= 1'b0;
    end else begin
      hold_r        <= again;
      skid_beat_r   <= again && (skid_beat_r || accept);
      skid_flush_r  <= again && (skid_flush_r || flush_go);
      skid_lookup_r <= again && (skid_lookup_r || lookup);
      if (again) begin
        d_valid_r   <= 1'b1;
        d_flush_r   <= 1'b0;
        d_forward_r <= 1'b1;
      end else if (restore) begin
        d_valid_r   <= skid_beat_r;
        d_flush_r   <= skid_flush_r;
        d_forward_r <= skid_lookup_r && (skid_channel_r == d_channel_r);
      end else begin
        d_valid_r   <= accept;
        d_flush_r   <= flush_go;
        d_forward_r <= lookup && decide && (d_channel_r == lookup_channel);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      skid_r <= in_stage;
    end
    if (lookup) begin
      skid_channel_r <= lookup_channel;
    end
    if ((accept && !again) || (restore && skid_beat_r)) begin
      d_first_r     <= next_stage.first;
      d_last_r      <= next_stage.last;
      d_ring_r      <= next_stage.ring;
      d_data_r      <= next_stage.data;
      d_need_r      <= next_stage.need;
      d_end_low_r   <= next_stage.end_low;
      d_end_carry_r <= next_stage.end_carry;
      d_seq_high_r  <= next_stage.seq_high;
      d_span_high_r <= next_stage.span_high;
    end
    if ((lookup && !again) || (restore && skid_lookup_r)) begin
      d_channel_r <= hold_r ? skid_channel_r : lookup_channel;
    end
    if (lookup) begin
      d_flag_valid_r  <= range_valid_r[lookup_channel];
      d_flag_queued_r <= range_queued_r[lookup_channel];
    end
  end

  // ring reservation state
  logic [NUM_RINGS-1:0][31:0] reserved_r;
  logic [NUM_RINGS-1:0][31:0] reserved_nxt;
  logic [NUM_RINGS-1:0][31:0] space_r;
  logic [NUM_RINGS-1:0][31:0] dropped_r;
  logic taken_a_valid_r;
  logic [RING_W-1:0] taken_a_ring_r;
  logic [THRESHOLD_W-1:0] taken_a_amount_r;
  logic taken_b_valid_r;
  logic [RING_W-1:0] taken_b_ring_r;

  // open message
  logic keep_r;
  logic [RING_W-1:0] open_ring_r;
  logic [GEN_W-1:0] open_gen_r;
  logic [31:0] next_slot_r;

  // decision
  range_entry_t entry;
  range_entry_t entry_nxt;
  logic [RING_W-1:0] ring;
  logic [RING_W-1:0] old_ring;
  logic [THRESHOLD_W-1:0] taken_ring;
  logic [THRESHOLD_W-1:0] taken_old;
  logic fits_message;
  logic fits_both;
  logic fits_old;
  logic [31:0] reserved_ring;
  logic [31:0] reserved_old;
  logic [31:0] sum_message;
  logic [31:0] sum_both;
  logic [31:0] sum_marker;
  logic [31:0] message_slot;
  logic [31:0] message_next;
  logic marker_take;
  logic marker_same;
  logic message_take;
  logic drop;
  logic flush_blocked;
  logic is_start;
  logic owes;
  logic multi;
  logic part_start;
  logic [SEQ_W-1:0] part_first;
  logic [SEQ_W-1:0] part_end;
  range_entry_t popped;
  range_t fresh;

  assign entry = d_forward_r ? forward_entry_r : {d_flag_queued_r, d_flag_valid_r, range_rd_data};

  assign d_record = record_t'(d_data_r[RECORD_BYTES*8-1:0]);
  assign is_start = (d_record.rec_type == REC_SESSION_START);
  // a snapshot message lies outside the channel's sequence space, so dropping it owes nothing
  assign owes = !((d_record.rec_type == REC_MESSAGE) && d_record.flags[FLAG_SNAPSHOT]);

  assign ring = d_ring_r;
  assign old_ring = entry.range.ring;

  // the space registers lag one decision, so its reservation is added to the need
  always_comb begin
    taken_ring = '0;
    if (taken_a_valid_r && (taken_a_ring_r == ring)) begin
      taken_ring = taken_a_amount_r;
    end else if (taken_b_valid_r && (taken_b_ring_r == ring)) begin
      taken_ring = THRESHOLD_W'(1);
    end
    taken_old = '0;
    if (taken_a_valid_r && (taken_a_ring_r == old_ring)) begin
      taken_old = taken_a_amount_r;
    end else if (taken_b_valid_r && (taken_b_ring_r == old_ring)) begin
      taken_old = THRESHOLD_W'(1);
    end
  end

  assign fits_message = fits(space_r[ring], THRESHOLD_W'(d_need_r) + taken_ring);
  assign fits_both = fits(space_r[ring], THRESHOLD_W'(d_need_r) + taken_ring + 1'b1);
  assign fits_old = fits(space_r[old_ring], taken_old + 1'b1);

  assign reserved_ring = reserved_r[ring];
  assign reserved_old = reserved_r[old_ring];
  assign sum_message = reserved_ring + 32'(d_need_r);
  assign sum_both = reserved_ring + 32'(d_need_r) + 32'd1;
  assign sum_marker = reserved_old + 32'd1;
  assign message_slot = marker_same ? reserved_ring + 32'd1 : reserved_ring;
  assign message_next = marker_same ? reserved_ring + 32'd2 : reserved_ring + 32'd1;

  // a flush marker must not land between the rows of an open message of its ring
  assign flush_blocked = keep_r && (open_ring_r == old_ring);

  // owed records leave one per row, oldest first
  assign multi = entry.valid && (entry.range.has_next
      || (entry.range.has_range && entry.range.has_start));
  assign part_start = !entry.range.has_range;
  assign part_first = entry.range.has_range ? entry.range.first : entry.range.start;
  assign part_end = entry.range.has_range ? entry.range.last_end : entry.range.start;

  always_comb begin
    popped = entry;
    if (entry.range.has_range) begin
      popped.range.has_range = 1'b0;
    end else begin
      popped.range.has_start = 1'b0;
      popped.range.has_range = entry.range.has_next;
      popped.range.first     = entry.range.next_first;
      popped.range.last_end  = entry.range.next_end;
      popped.range.has_next  = 1'b0;
    end
    popped.valid    = popped.range.has_range || popped.range.has_start;

    fresh           = entry.range;
    fresh.ring      = ring;
    fresh.has_range = 1'b0;
    fresh.has_start = 1'b0;
    fresh.has_next  = 1'b0;
  end

  always_comb begin
    entry_nxt    = entry;
    marker_take  = 1'b0;
    marker_same  = 1'b0;
    message_take = 1'b0;
    drop         = 1'b0;
    queue_push   = 1'b0;
    again        = 1'b0;

    if (d_valid_r && d_first_r) begin
      if (multi && i_ring_active[old_ring] && fits_old) begin
        // all but the last owed record go out ahead of the decision, one per cycle
        marker_take = 1'b1;
        again       = 1'b1;
        entry_nxt   = popped;
      end else if (!i_ring_active[ring]) begin
        drop = 1'b1;
      end else if (entry.valid && (old_ring == ring)) begin
        if (fits_both) begin
          marker_take     = 1'b1;
          marker_same     = 1'b1;
          message_take    = 1'b1;
          entry_nxt.valid = 1'b0;
        end else begin
          drop = 1'b1;
          if (owes) begin
            entry_nxt.range = grow(entry.range, is_start, d_record.seq, d_end);
          end
        end
      end else if (entry.valid && i_ring_active[old_ring] && !fits_old) begin
        drop = 1'b1;
        if (owes) begin
          entry_nxt.range = grow(entry.range, is_start, d_record.seq, d_end);
        end
      end else begin
        marker_take     = entry.valid && i_ring_active[old_ring];
        entry_nxt.valid = 1'b0;
        if (fits_message) begin
          message_take = 1'b1;
        end else begin
          drop            = 1'b1;
          entry_nxt.valid = owes;
          entry_nxt.range = grow(fresh, is_start, d_record.seq, d_end);
        end
      end
      if (entry_nxt.valid && !entry_nxt.queued) begin
        queue_push       = 1'b1;
        entry_nxt.queued = 1'b1;
      end
    end else if (d_flush_r) begin
      if (!entry.valid || !i_ring_active[old_ring]) begin
        entry_nxt.valid  = 1'b0;
        entry_nxt.queued = 1'b0;
      end else if (fits_old && !flush_blocked) begin
        marker_take      = 1'b1;
        entry_nxt        = popped;
        entry_nxt.queued = popped.valid;
        queue_push       = popped.valid;
      end else begin
        queue_push = 1'b1;
      end
    end
  end

  // range table, flag bits in flops so that reset clears them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_valid_r  <= '0;
      range_queued_r <= '0;
    end else if (decide) begin
      range_valid_r[d_channel_r]  <= entry_nxt.valid;
      range_queued_r[d_channel_r] <= entry_nxt.queued;
    end
  end

  always_ff @(posedge i_clk) begin
    if (decide) begin
      forward_entry_r <= entry_nxt;
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(range_t)),
      .LANES(1)
  ) u_range_ram (
      .i_clk     (i_clk),
      .i_wr_en   (decide),
      .i_wr_addr (d_channel_r),
      .i_wr_data (entry_nxt.range),
      .i_wr_lanes(1'b1),
      .i_rd_en   (lookup),
      .i_rd_addr (lookup_channel),
      .o_rd_data (range_rd_data)
  );

  dfh_dma_queue #(
      .WIDTH(RING_W + CHANNEL_W),
      .DEPTH(NUM_CHANNELS)
  ) u_flush_queue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(queue_push),
      .o_push_ready(queue_push_ready),
      .i_push_data ({entry_nxt.range.ring, d_channel_r}),
      .o_pop_valid (queue_valid),
      .i_pop_ready (flush_go),
      .o_pop_data  ({queue_ring, queue_channel}),
      .o_busy      (queue_busy)
  );

  assign flush_room = !i_ring_active[queue_ring] || fits(space_r[queue_ring], THRESHOLD_W'(2));

  // reservations and space
  logic space_refresh;

  // every read of space_r follows a cycle with a beat, a queued flush or a decision, so space_r
  // is refreshed only then and holds still while the block has no work
  assign space_refresh = i_beat_valid || queue_valid || d_valid_r;

  always_comb begin
    for (int r = 0; r < NUM_RINGS; r++) begin
      reserved_nxt[r] = reserved_r[r];
      if (message_take && (ring == RING_W'(r))) begin
        reserved_nxt[r] = marker_same ? sum_both : sum_message;
      end
      if (marker_take && !marker_same && (old_ring == RING_W'(r))) begin
        reserved_nxt[r] = sum_marker;
      end
      if (i_ring_restart[r]) begin
        reserved_nxt[r] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r      <= '0;
      space_r         <= '0;
      dropped_r       <= '0;
      taken_a_valid_r <= 1'b0;
      taken_b_valid_r <= 1'b0;
    end else begin
      reserved_r <= reserved_nxt;
      if (space_refresh) begin
        for (int r = 0; r < NUM_RINGS; r++) begin
          space_r[r] <= (32'd1 << (i_ring_cfg[r].size_log2 - 5'(SLOT_SHIFT)))
              - (i_ring_restart[r] ? 32'd0 : reserved_r[r]) + i_ring_cfg[r].consumer;
        end
      end
      if (drop) begin
        dropped_r[ring] <= dropped_r[ring] + 32'd1;
      end
      taken_a_valid_r <= message_take;
      taken_b_valid_r <= marker_take && !marker_same;
    end
  end

  always_ff @(posedge i_clk) begin
    if (message_take) begin
      taken_a_ring_r   <= ring;
      taken_a_amount_r <= THRESHOLD_W'(d_need_r) + THRESHOLD_W'(marker_same);
    end
    if (marker_take && !marker_same) begin
      taken_b_ring_r <= old_ring;
    end
  end

  assign o_dropped = dropped_r;

  // open message
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keep_r <= 1'b0;
    end else if (d_valid_r) begin
      if (d_first_r) begin
        keep_r <= message_take && !d_last_r;
      end else if (d_last_r) begin
        keep_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (d_valid_r) begin
      if (d_first_r) begin
        open_ring_r <= ring;
        open_gen_r  <= i_ring_gen[ring];
        next_slot_r <= message_next;
      end else begin
        next_slot_r <= next_slot_r + 32'd1;
      end
    end
  end

  // rows for staging, marker first except behind a continuation beat
  logic data_row;
  logic [OUT_DATA_W-1:0] marker_data;
  record_t marker;
  row_meta_t data_meta;
  row_meta_t marker_meta;
  logic row_load;

  assign data_row = d_valid_r && (d_first_r ? message_take : keep_r);
  assign row_load = data_row || marker_take;

  // the marker count is subtracted in two halves, the upper half after the row register,
  // because a 64-bit borrow chain behind the range ram read does not fit in one cycle
  logic [HALF_W:0] count_low;
  logic [1:0][OUT_DATA_W-1:0] row_data_r;
  logic [1:0] row_marker_r;
  logic [HALF_W-1:0] marker_end_high_r;
  logic [HALF_W-1:0] marker_first_high_r;
  logic marker_borrow_r;
  logic [HALF_W-1:0] count_high;
  record_t [1:0] out_record;

  assign count_low = {1'b0, part_end[HALF_W-1:0]} - {1'b0, part_first[HALF_W-1:0]};

  always_comb begin
    marker                 = '0;
    marker.rec_type        = part_start ? REC_SESSION_START : REC_LOST;
    marker.flags           = 8'(1 << FLAG_RING_OVERFLOW);
    marker.channel         = 16'(d_channel_r);
    marker.seq             = part_first;
    marker.count           = SEQ_W'(count_low[HALF_W-1:0]);
    marker_data            = OUT_DATA_W'(marker);

    data_meta.ring         = ring;
    data_meta.gen          = d_first_r ? i_ring_gen[ring] : open_gen_r;
    data_meta.slot         = d_first_r ? message_slot : next_slot_r;
    data_meta.record_end   = d_last_r;

    marker_meta.ring       = old_ring;
    marker_meta.gen        = i_ring_gen[old_ring];
    marker_meta.slot       = reserved_old;
    marker_meta.record_end = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_row_valid <= '0;
    end else if (d_flush_r) begin
      o_row_valid <= {marker_take, data_row};
    end else begin
      o_row_valid <= {data_row, marker_take};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_marker_r <= '0;
    end else if (row_load && d_flush_r) begin
      row_marker_r <= {marker_take, 1'b0};
    end else if (row_load) begin
      row_marker_r <= {1'b0, marker_take};
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_load && d_flush_r) begin
      row_data_r[0] <= d_data_r;
      o_row_meta[0] <= data_meta;
      row_data_r[1] <= marker_data;
      o_row_meta[1] <= marker_meta;
    end else if (row_load) begin
      row_data_r[0] <= marker_data;
      o_row_meta[0] <= marker_meta;
      row_data_r[1] <= d_data_r;
      o_row_meta[1] <= data_meta;
    end
    if (marker_take) begin
      marker_end_high_r   <= part_end[SEQ_W-1:HALF_W];
      marker_first_high_r <= part_first[SEQ_W-1:HALF_W];
      marker_borrow_r     <= count_low[HALF_W];
    end
  end

  // upper half of the marker count
  assign count_high = marker_end_high_r - marker_first_high_r - HALF_W'(marker_borrow_r);

  always_comb begin
    for (int row = 0; row < 2; row++) begin
      out_record[row] = record_t'(row_data_r[row][RECORD_BYTES*8-1:0]);
      if (row_marker_r[row]) begin
        out_record[row].count[SEQ_W-1:HALF_W] = count_high;
      end
      o_row_data[row] = {row_data_r[row][OUT_DATA_W-1:RECORD_BYTES*8], out_record[row]};
    end
  end

  // work in hand
  assign o_busy = d_valid_r || d_flush_r || d_forward_r || queue_busy || yield_r || hold_r
      || skid_beat_r || skid_flush_r || skid_lookup_r
      || (flush_wait_r != '0) || taken_a_valid_r || taken_b_valid_r || (o_row_valid != '0)
      || (ready_r != (i_stage_free >= STAGE_PTR_W'(READY_FREE)));

`ifndef SYNTHESIS
  logic [NEED_W-1:0] beats_r;
  logic [NEED_W-1:0] need_r;

  always_ff @(posedge i_clk) begin
    if (data_row) begin
      beats_r <= d_first_r ? NEED_W'(1) : beats_r + 1'b1;
      if (d_first_r) begin
        need_r <= d_need_r;
      end
    end
  end

  property p_one_decision;
    @(posedge i_clk) disable iff (!i_rst_n) !(d_valid_r && d_first_r && d_flush_r);
  endproperty
  a_one_decision :
  assert property (p_one_decision);

  property p_flush_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) (yield_r && queue_valid && ready_r && !hold_r) |-> flush_go;
  endproperty
  a_flush_bounded :
  assert property (p_flush_bounded);

  // a valid entry owes its range or a session start, and a later range only behind a start
  property p_owed_order;
    @(posedge i_clk) disable iff (!i_rst_n) (decide && entry_nxt.valid)
        |-> (entry_nxt.range.has_range || entry_nxt.range.has_start)
        && (!entry_nxt.range.has_next || entry_nxt.range.has_start);
  endproperty
  a_owed_order :
  assert property (p_owed_order);

  // a record never goes out with more than one owed record ahead of it in the same decision
  property p_one_owed_ahead;
    @(posedge i_clk) disable iff (!i_rst_n) (d_valid_r && d_first_r && marker_take && !again)
        |-> !multi;
  endproperty
  a_one_owed_ahead :
  assert property (p_one_owed_ahead);

  // nothing is taken while a decision repeats, so the skid registers are never overwritten
  property p_hold_quiet;
    @(posedge i_clk) disable iff (!i_rst_n) hold_r |-> !accept && !flush_go;
  endproperty
  a_hold_quiet :
  assert property (p_hold_quiet);

  property p_skid_held;
    @(posedge i_clk) disable iff (!i_rst_n) (skid_beat_r || skid_flush_r) |-> hold_r;
  endproperty
  a_skid_held :
  assert property (p_skid_held);

  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) queue_push |-> queue_push_ready;
  endproperty
  a_queue_room :
  assert property (p_queue_room);

  // a kept message fills exactly the slots reserved from its length
  property p_single_beat_length;
    @(posedge i_clk) disable iff (!i_rst_n) (data_row && d_first_r && d_last_r) |-> (d_need_r == 1);
  endproperty
  a_single_beat_length :
  assert property (p_single_beat_length);

  property p_message_length;
    @(posedge i_clk) disable iff (!i_rst_n)
      (data_row && !d_first_r && d_last_r) |-> (beats_r + 1'b1 == need_r);
  endproperty
  a_message_length :
  assert property (p_message_length);

  property p_beat_within_message;
    @(posedge i_clk) disable iff (!i_rst_n)
      (data_row && !d_first_r && !d_last_r) |-> (beats_r + 1'b1 < need_r);
  endproperty
  a_beat_within_message :
  assert property (p_beat_within_message);

  property p_idle_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (!o_busy && !i_beat_valid && (i_ring_restart == '0))
        |=> $stable(
        {in_message_r, ready_r, flush_wait_r, yield_r, d_valid_r, d_flush_r, d_forward_r}
    ) && $stable(
        {hold_r, skid_beat_r, skid_flush_r, skid_lookup_r}
    ) && $stable(
        {range_valid_r, range_queued_r, reserved_r, space_r, dropped_r, keep_r}
    ) && $stable(
        {taken_a_valid_r, taken_b_valid_r, o_row_valid, row_data_r, o_row_meta}
    ) && $stable(
        {row_marker_r, marker_end_high_r, marker_first_high_r, marker_borrow_r}
    );
  endproperty
  a_idle_stable :
  assert property (p_idle_stable);
`endif

endmodule
