module dfh_rcv_build
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input session_cfg_t [NUM_SESSIONS-1:0] i_sessions,
    input logic         [      TICK_W-1:0] i_now_us,
    input logic                            i_long_stop,
    input logic         [NUM_SESSIONS-1:0] i_bucket_restart,

    // job queue, and jobs that go back to its tail
    input  logic                     i_job_valid,
    output logic                     o_job_ready,
    input  logic     [GAP_REC_W-1:0] i_job,
    output logic                     o_requeue_valid,
    output logic     [GAP_REC_W-1:0] o_requeue,
    output job_ack_t                 o_job_ack,

    input logic [NUM_GAP_RECORDS-1:0] i_rec_valid,
    input logic [NUM_GAP_RECORDS-1:0] i_rec_want,
    input logic [NUM_GAP_RECORDS-1:0] i_rec_restart,

    // record rams, and the writes of updates, which take on a gap with an info write
    output logic                        o_rec_rd_en,
    output logic        [GAP_REC_W-1:0] o_rec_rd_addr,
    input  rec_bounds_t                 i_bounds,
    input  rec_info_t                   i_info,
    input  logic                        i_bounds_write,
    input  logic                        i_info_write,
    input  logic        [GAP_REC_W-1:0] i_bounds_record,

    // template ram
    output logic                  o_tpl_rd_en,
    output logic [ SESSION_W-1:0] o_tpl_rd_session,
    input  logic [TEMPLATE_W-1:0] i_tpl_data,

    output logic                  o_req_tvalid,
    input  logic                  i_req_tready,
    output logic [REQ_DATA_W-1:0] o_req_tdata,
    output logic [REQ_KEEP_W-1:0] o_req_tkeep,
    output logic                  o_req_tlast,
    output logic [    PORT_W-1:0] o_req_tdest,

    output logic o_busy
);

  localparam int BEAT_BYTES = REQ_DATA_W / 8;
  localparam int BEAT_WORDS = BEAT_BYTES / 2;
  localparam int POS_W = FRAME_LEN_W;
  localparam logic [15:0] PROTOCOL_UDP = 16'd17;

  typedef enum logic [3:0] {
    BUILD_IDLE   = 4'd0,
    BUILD_FETCH  = 4'd1,
    BUILD_PREP   = 4'd2,
    BUILD_SPAN   = 4'd3,
    BUILD_DECIDE = 4'd4,
    BUILD_SCAN   = 4'd5,
    BUILD_SUM    = 4'd6,
    BUILD_FOLD   = 4'd7,
    BUILD_SEND   = 4'd8
  } build_e;

  typedef logic [BEAT_BYTES-1:0][7:0] beat_t;

  typedef struct packed {
    logic [REQ_DATA_W-1:0] data;
    logic [REQ_KEEP_W-1:0] keep;
    logic                  last;
    logic [PORT_W-1:0]     dest;
  } req_beat_t;

  build_e state_r;
  logic [GAP_REC_W-1:0] record_r;
  rec_bounds_t bounds_r;
  // the cursor of the row goes to cursor_r
  /* verilator lint_off UNUSEDSIGNAL */
  rec_info_t info_r;
  /* verilator lint_on UNUSEDSIGNAL */
  // reserved bits and the timer fields of the session are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  session_cfg_t cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic restart_r;
  logic [SEQ_W-1:0] cursor_r;
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] remaining_r;
  logic [SEQ_W-1:0] limit_r;
  logic more_r;
  logic [31:0] max_count_r;
  logic [31:0] count_r;

  // job intake
  logic take;
  logic take_live;

  assign o_job_ready = (state_r == BUILD_IDLE);
  assign take = i_job_valid && o_job_ready;
  assign take_live = i_rec_valid[i_job] && i_rec_want[i_job];
  assign o_rec_rd_en = take;
  assign o_rec_rd_addr = i_job;

  // next sequence to request, per record
  logic cursor_wr_en;
  logic [SEQ_W-1:0] cursor_wr_data;
  logic [SEQ_W-1:0] cursor_rd_data;
  logic [NUM_GAP_RECORDS-1:0] unwritten_r;
  logic retaken_r;

  dfh_ram_1r1w #(
      .DEPTH(NUM_GAP_RECORDS),
      .WIDTH(SEQ_W),
      .LANES(1)
  ) u_cursor_ram (
      .i_clk     (i_clk),
      .i_wr_en   (cursor_wr_en),
      .i_wr_addr (record_r),
      .i_wr_data (cursor_wr_data),
      .i_wr_lanes(1'b1),
      .i_rd_en   (take),
      .i_rd_addr (i_job),
      .o_rd_data (cursor_rd_data)
  );

  // A record that takes on a gap reads its cursor from the info ram until the builder writes the
  // cursor ram for it. The take-on wins over a write in the same cycle, which is from a pass of
  // the record's previous gap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unwritten_r <= '1;
    end else begin
      if (cursor_wr_en) unwritten_r[record_r] <= 1'b0;
      if (i_info_write) unwritten_r[i_bounds_record] <= 1'b1;
    end
  end

  // a take-on from the cycle of the read on leaves the pass with rows of the previous gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retaken_r <= 1'b0;
    end else if (take) begin
      retaken_r <= i_info_write && (i_bounds_record == i_job);
    end else if (i_info_write && (i_bounds_record == record_r)) begin
      retaken_r <= 1'b1;
    end
  end

  // Token buckets keep the time of their last token instead of counting ticks, so they need no
  // clock while they are full or the engine is stopped. A stop of two laps fills them all.
  logic [NUM_SESSIONS-1:0][7:0] tokens_r;
  logic [NUM_SESSIONS-1:0][TICK_W-1:0] token_time_r;
  logic token_ok;
  logic send;

  assign token_ok = (cfg_r.token_interval_us == '0) || (tokens_r[info_r.session] != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tokens_r <= '0;
    end else begin
      for (int session = 0; session < NUM_SESSIONS; session++) begin
        logic gain;
        logic consume;
        gain = (i_sessions[session].token_interval_us != '0) &&
            (tokens_r[session] < i_sessions[session].bucket_depth) &&
            ((i_now_us - token_time_r[session]) >= TICK_W'(i_sessions[session].token_interval_us));
        consume = send && (info_r.session == SESSION_W'(session)) &&
            (cfg_r.token_interval_us != '0);
        if (i_bucket_restart[session]) begin
          tokens_r[session] <= '0;
        end else if (i_long_stop) begin
          tokens_r[session] <= i_sessions[session].bucket_depth;
        end else begin
          tokens_r[session] <= tokens_r[session] + 8'(gain) - 8'(consume);
        end
      end
    end
  end

  // a bucket that loses a token while full starts its interval then
  always_ff @(posedge i_clk) begin
    for (int session = 0; session < NUM_SESSIONS; session++) begin
      logic full;
      full = (tokens_r[session] >= i_sessions[session].bucket_depth);
      if (i_bucket_restart[session]) begin
        token_time_r[session] <= i_now_us;
      end else if (!full && ((i_now_us - token_time_r[session]) >=
                             TICK_W'(i_sessions[session].token_interval_us))) begin
        token_time_r[session] <= token_time_r[session] +
            TICK_W'(i_sessions[session].token_interval_us);
      end else if (full && send && (info_r.session == SESSION_W'(session))) begin
        token_time_r[session] <= i_now_us;
      end
    end
  end

  // Bounds written after the read of the pass, also in the cycle of the read, which returns the
  // old row. A retransmission pass that would end goes round again with the new bounds.
  logic moved_r;
  logic moved;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      moved_r <= 1'b0;
    end else if (take) begin
      moved_r <= i_bounds_write && (i_bounds_record == i_job);
    end else if (i_bounds_write && (i_bounds_record == record_r)) begin
      moved_r <= 1'b1;
    end
  end

  assign moved = (moved_r || (i_bounds_write && (i_bounds_record == record_r))) &&
      (info_r.mode != RECOVERY_SNAPSHOT);

  // decision on the fetched job
  logic drop;
  logic finish;
  logic defer;
  logic [31:0] max_count;
  logic [31:0] count;
  logic short_span;

  always_comb begin
    max_count = (cfg_r.max_count == '0) ? 32'd1 : cfg_r.max_count;
    short_span = (remaining_r < SEQ_W'(max_count_r));
    count = short_span ? 32'(remaining_r) : max_count_r;
    drop = !i_rec_valid[record_r] || !i_rec_want[record_r];
    finish = !drop && (retaken_r || !cfg_r.enable || !more_r);
    defer = !drop && !finish && !token_ok;
    send = (state_r == BUILD_DECIDE) && !drop && !finish && token_ok;
  end

  always_comb begin
    o_job_ack = '{
        valid: 1'b0,
        record: record_r,
        clear_pending: 1'b0,
        clear_want: 1'b0,
        clear_restart: 1'b0
    };
    o_requeue_valid = 1'b0;
    o_requeue = record_r;
    cursor_wr_en = 1'b0;
    cursor_wr_data = short_span ? bounds_r.end_seq : limit_r;
    if (take && !take_live) begin
      o_job_ack = '{
          valid: 1'b1,
          record: i_job,
          clear_pending: 1'b1,
          clear_want: 1'b0,
          clear_restart: 1'b0
      };
    end else if (state_r == BUILD_FETCH) begin
      // the restart is taken when it is read, so a later expiry can set it again
      o_job_ack.valid = i_rec_restart[record_r];
      o_job_ack.clear_restart = 1'b1;
    end else if (state_r == BUILD_DECIDE) begin
      o_job_ack.valid = 1'b1;
      if (drop) begin
        o_job_ack.clear_pending = 1'b1;
      end else if (retaken_r) begin
        // the job stays pending for the new gap, whose round it may already serve
        o_requeue_valid = 1'b1;
      end else begin
        cursor_wr_en = 1'b1;
        if (finish || defer) cursor_wr_data = seq_r;
        if (finish && !i_rec_restart[record_r] && !moved) begin
          o_job_ack.clear_pending = 1'b1;
          o_job_ack.clear_want = 1'b1;
        end else if (finish || defer) begin
          // an expiry or new bounds since the fetch ask for another pass
          o_requeue_valid = 1'b1;
        end else if (((info_r.mode != RECOVERY_SNAPSHOT) && (remaining_r > SEQ_W'(count))) ||
                     i_rec_restart[record_r] || moved) begin
          o_requeue_valid = 1'b1;
        end else begin
          o_job_ack.clear_pending = 1'b1;
          o_job_ack.clear_want = 1'b1;
        end
      end
    end
  end

  // frame geometry, taken from the session registers ahead of the beats
  logic [FRAME_LEN_W-1:0] template_len;
  logic [POS_W-1:0] ip_offset;
  logic [POS_W:0] pseudo_start;
  logic [POS_W:0] pseudo_end;
  logic [FRAME_LEN_W-1:0] len_r;
  logic [15:0] total_len_r;
  logic [BEATS_W-1:0] last_beat_r;
  logic [POS_W:0] pseudo_start_r;
  logic [POS_W:0] pseudo_end_r;
  logic [POS_W:0] ip_end_r;
  logic [POS_W-1:0] udp_offset_r;
  logic [15:0] udp_len_r;

  assign template_len = (cfg_r.template_len > FRAME_LEN_W'(TEMPLATE_BYTES)) ?
      FRAME_LEN_W'(TEMPLATE_BYTES) : ((cfg_r.template_len == '0) ? FRAME_LEN_W'(1) :
      cfg_r.template_len);
  assign ip_offset = POS_W'(cfg_r.ip_offset);

  // a pseudo-header word from byte 63 reads as zero
  always_comb begin
    pseudo_start = (POS_W + 1)'(ip_offset) + (POS_W + 1)'(12);
    pseudo_end   = pseudo_start + (POS_W + 1)'(8);
    if (ip_offset[0] && (pseudo_end > (POS_W + 1)'(TEMPLATE_BYTES - 1))) begin
      pseudo_end = (POS_W + 1)'(TEMPLATE_BYTES - 1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == BUILD_PREP) begin
      len_r <= template_len;
      total_len_r <= 16'(template_len) - 16'(ip_offset);
      last_beat_r <= BEATS_W'((template_len - 1'b1) >> 4);
      pseudo_start_r <= pseudo_start;
      pseudo_end_r <= pseudo_end;
    end
  end

  // The template row is read again in every cycle in which its data is needed, because a register
  // access may read another row in a cycle without a builder read.
  logic scan_read;
  logic send_read;
  logic [BEATS_W-1:0] read_beat_r;
  logic [BEATS_W-1:0] data_beat_r;

  assign scan_read = (state_r == BUILD_SPAN) || (state_r == BUILD_DECIDE) ||
      ((state_r == BUILD_SCAN) && (data_beat_r != last_beat_r));
  assign o_tpl_rd_en = scan_read || send_read;
  assign o_tpl_rd_session = info_r.session;

  // header length from the template, ahead of the first beat
  always_ff @(posedge i_clk) begin
    if (state_r == BUILD_DECIDE) begin
      logic [3:0] ihl;
      logic [POS_W-1:0] udp_offset;
      ihl = i_tpl_data[8*cfg_r.ip_offset+:4];
      udp_offset = ip_offset + POS_W'({ihl, 2'b00});
      ip_end_r <= (POS_W + 1)'(ip_offset) + (POS_W + 1)'({ihl, 2'b00});
      udp_offset_r <= udp_offset;
      udp_len_r <= 16'(len_r) - 16'(udp_offset);
    end
  end

  // inserted fields of the beat whose template bytes the ram holds
  logic [15:0] ip_checksum_r;
  logic [15:0] udp_checksum_r;
  beat_t beat;
  logic [REQ_KEEP_W-1:0] beat_keep;

  // field bytes rotated to their place in any beat, since a beat starts at a multiple of 16
  function automatic beat_t rotate(input beat_t bytes, input logic [3:0] amount);
    beat_t rotated;
    rotated = bytes;
    for (int stage = 0; stage < 4; stage++) begin
      if (amount[stage]) begin
        beat_t step;
        for (int index = 0; index < BEAT_BYTES; index++) begin
          step[index] = rotated[(index-(1<<stage))&(BEAT_BYTES-1)];
        end
        rotated = step;
      end
    end
    return rotated;
  endfunction

  function automatic logic [BEAT_BYTES-1:0] rotate_mask(input logic [BEAT_BYTES-1:0] mask,
                                                        input logic [3:0] amount);
    logic [BEAT_BYTES-1:0] rotated;
    rotated = mask;
    for (int stage = 0; stage < 4; stage++) begin
      if (amount[stage]) begin
        logic [BEAT_BYTES-1:0] step;
        for (int index = 0; index < BEAT_BYTES; index++) begin
          step[index] = rotated[(index-(1<<stage))&(BEAT_BYTES-1)];
        end
        rotated = step;
      end
    end
    return rotated;
  endfunction

  // bytes of a 16-byte field at offset that fall into the beat
  function automatic logic [BEAT_BYTES-1:0] window(input logic [POS_W-1:0] offset,
                                                   input logic [BEATS_W-1:0] beat_index);
    logic [BEAT_BYTES-1:0] covered;
    logic [POS_W-4:0] first;
    first = {1'b0, offset[POS_W-1:4]};
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (index >= int'(offset[3:0])) begin
        covered[index] = ((POS_W - 3)'(beat_index) == first);
      end else begin
        covered[index] = ((POS_W - 3)'(beat_index) == first + 1'b1);
      end
    end
    return covered;
  endfunction

  always_comb begin
    beat_t id_bytes;
    beat_t seq_bytes;
    beat_t count_bytes;
    beat_t ip_bytes;
    beat_t udp_bytes;
    logic [BEAT_BYTES-1:0] id_mask;
    logic [BEAT_BYTES-1:0] seq_mask;
    logic [BEAT_BYTES-1:0] count_mask;
    logic [BEAT_BYTES-1:0] ip_mask;
    logic [BEAT_BYTES-1:0] udp_mask;
    logic [BEAT_BYTES-1:0] id_hit;
    logic [BEAT_BYTES-1:0] seq_hit;
    logic [BEAT_BYTES-1:0] count_hit;
    logic [BEAT_BYTES-1:0] ip_hit;
    logic [BEAT_BYTES-1:0] udp_hit;
    int seq_width;
    int count_width;

    // fields at offset zero
    seq_width = cfg_r.seq_64 ? 8 : 4;
    count_width = cfg_r.count_32 ? 4 : 2;
    id_bytes = beat_t'(info_r.session_id);
    seq_bytes = '0;
    count_bytes = '0;
    id_mask = '0;
    seq_mask = '0;
    count_mask = '0;
    for (int index = 0; index < BEAT_BYTES; index++) begin
      id_mask[index] = cfg_r.insert_id && (index < int'(cfg_r.id_len));
    end
    for (int index = 0; index < 8; index++) begin
      if (index < seq_width) begin
        seq_bytes[index] = cfg_r.seq_big_endian ? seq_r[8*(seq_width-1-index)+:8] :
            seq_r[8*index+:8];
        seq_mask[index] = 1'b1;
      end
    end
    for (int index = 0; index < 4; index++) begin
      if (index < count_width) begin
        count_bytes[index] = cfg_r.count_big_endian ? count_r[8*(count_width-1-index)+:8] :
            count_r[8*index+:8];
        count_mask[index] = 1'b1;
      end
    end
    ip_bytes = '0;
    {ip_bytes[2], ip_bytes[3]} = total_len_r;
    {ip_bytes[10], ip_bytes[11]} = ip_checksum_r;
    ip_mask = 16'h0C0C;
    udp_bytes = '0;
    {udp_bytes[0], udp_bytes[1]} = info_r.reply_port;
    {udp_bytes[4], udp_bytes[5]} = udp_len_r;
    {udp_bytes[6], udp_bytes[7]} = udp_checksum_r;
    udp_mask = 16'h00F3;

    // placed in this beat
    id_bytes = rotate(id_bytes, cfg_r.id_offset[3:0]);
    seq_bytes = rotate(seq_bytes, cfg_r.seq_offset[3:0]);
    count_bytes = rotate(count_bytes, cfg_r.count_offset[3:0]);
    ip_bytes = rotate(ip_bytes, ip_offset[3:0]);
    udp_bytes = rotate(udp_bytes, udp_offset_r[3:0]);
    id_hit = rotate_mask(id_mask, cfg_r.id_offset[3:0]) &
        window(POS_W'(cfg_r.id_offset), data_beat_r);
    seq_hit = rotate_mask(seq_mask, cfg_r.seq_offset[3:0]) &
        window(POS_W'(cfg_r.seq_offset), data_beat_r);
    count_hit = rotate_mask(count_mask, cfg_r.count_offset[3:0]) &
        window(POS_W'(cfg_r.count_offset), data_beat_r);
    ip_hit = rotate_mask(ip_mask, ip_offset[3:0]) & window(ip_offset, data_beat_r);
    udp_hit = rotate_mask(udp_mask, udp_offset_r[3:0]) & window(udp_offset_r, data_beat_r);

    // later fields win, bytes past the frame read zero
    beat = i_tpl_data[REQ_DATA_W*data_beat_r+:REQ_DATA_W];
    for (int index = 0; index < BEAT_BYTES; index++) begin
      if (id_hit[index]) beat[index] = id_bytes[index];
      if (seq_hit[index]) beat[index] = seq_bytes[index];
      if (count_hit[index]) beat[index] = count_bytes[index];
      if (ip_hit[index]) beat[index] = ip_bytes[index];
      if (udp_hit[index]) beat[index] = udp_bytes[index];
      beat_keep[index] = (POS_W'({data_beat_r, 4'(index)}) < len_r);
      if (!beat_keep[index]) beat[index] = '0;
    end
  end

  // Both sums are kept as a pair of 16-bit words in carry-save form, with the carry out of bit 15
  // rotated into bit 0. That keeps the one's-complement sum without a carry chain, and the pair
  // is zero only when every term was zero, as a plain sum would be.
  typedef struct packed {
    logic [15:0] sum;
    logic [15:0] carry;
  } pair_t;

  function automatic pair_t compress(input logic [15:0] first, input logic [15:0] second,
                                     input logic [15:0] third);
    logic [15:0] majority;
    majority = (first & second) | (first & third) | (second & third);
    return '{sum: first ^ second ^ third, carry: {majority[14:0], majority[15]}};
  endfunction

  function automatic pair_t merge(input pair_t left, input pair_t right);
    pair_t partial;
    partial = compress(left.sum, left.carry, right.sum);
    return compress(partial.sum, partial.carry, right.carry);
  endfunction

  // end-around carry taken from the plain sum, so both adders run side by side
  function automatic logic [15:0] fold(input pair_t pair);
    logic [16:0] plain;
    logic [15:0] raised;
    plain  = 17'(pair.sum) + 17'(pair.carry);
    raised = pair.sum + pair.carry + 16'd1;
    return plain[16] ? raised : plain[15:0];
  endfunction

  // word and byte selects of each beat, registered with it
  logic sum_valid_r;
  beat_t sum_data_r;
  logic [BEAT_WORDS-1:0] ip_word_r;
  logic [BEAT_WORDS-1:0] udp_word_r;
  logic [BEAT_BYTES-1:0] pseudo_byte_r;
  pair_t ip_pair_r;
  pair_t udp_pair_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= (state_r == BUILD_SCAN);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == BUILD_SCAN) begin
      sum_data_r <= beat;
      for (int word = 0; word < BEAT_WORDS; word++) begin
        logic [POS_W:0] at;
        at = (POS_W + 1)'({data_beat_r, 4'(2 * word)});
        ip_word_r[word]  <= (at >= (POS_W + 1)'(ip_offset)) && (at < ip_end_r);
        udp_word_r[word] <= (at >= (POS_W + 1)'(udp_offset_r)) && (at < (POS_W + 1)'(len_r));
      end
      for (int index = 0; index < BEAT_BYTES; index++) begin
        logic [POS_W:0] byte_at;
        byte_at = (POS_W + 1)'({data_beat_r, 4'(index)});
        pseudo_byte_r[index] <= (byte_at >= pseudo_start_r) && (byte_at < pseudo_end_r);
      end
    end
  end

  // The pseudo-header words start at ip_offset + 12, so at an odd offset they straddle the even
  // grid of the frame words. Their bytes then swap places within each frame word, which keeps the
  // plain sum of the pseudo-header words.
  always_ff @(posedge i_clk) begin
    if ((state_r == BUILD_SCAN) && (data_beat_r == '0)) begin
      ip_pair_r  <= '0;
      udp_pair_r <= '{sum: PROTOCOL_UDP, carry: udp_len_r};
    end else if (sum_valid_r) begin
      pair_t [BEAT_WORDS/2-1:0] ip_level;
      pair_t [  BEAT_WORDS-1:0] udp_level;

      // terms of the beat
      for (int word = 0; word < BEAT_WORDS; word++) begin
        logic [ 7:0] high;
        logic [ 7:0] low;
        logic [15:0] value;
        logic [15:0] pseudo;
        high = sum_data_r[2*word];
        low = sum_data_r[2*word+1];
        value = {high, low};
        high = pseudo_byte_r[2*word] ? high : '0;
        low = pseudo_byte_r[2*word+1] ? low : '0;
        pseudo = ip_offset[0] ? {low, high} : {high, low};
        udp_level[word] = '{sum: udp_word_r[word] ? value : '0, carry: pseudo};
        if (word % 2 == 0) begin
          ip_level[word/2].sum = ip_word_r[word] ? value : '0;
        end else begin
          ip_level[word/2].carry = ip_word_r[word] ? value : '0;
        end
      end

      // pair tree
      for (int round = 0; round < 2; round++) begin
        for (int index = 0; index < (BEAT_WORDS / 4) >> round; index++) begin
          ip_level[index<<(round+1)] =
              merge(ip_level[index<<(round+1)], ip_level[(index<<(round+1))+(1<<round)]);
        end
      end
      for (int round = 0; round < 3; round++) begin
        for (int index = 0; index < (BEAT_WORDS / 2) >> round; index++) begin
          udp_level[index<<(round+1)] =
              merge(udp_level[index<<(round+1)], udp_level[(index<<(round+1))+(1<<round)]);
        end
      end

      ip_pair_r  <= merge(ip_pair_r, ip_level[0]);
      udp_pair_r <= merge(udp_pair_r, udp_level[0]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == BUILD_DECIDE) begin
      ip_checksum_r  <= '0;
      udp_checksum_r <= '0;
    end else if (state_r == BUILD_FOLD) begin
      ip_checksum_r  <= ~fold(ip_pair_r);
      // a computed zero is sent as all ones, since zero means no checksum
      udp_checksum_r <= (fold(udp_pair_r) == '1) ? '1 : ~fold(udp_pair_r);
    end
  end

  // request beats leave through two entries, and a beat is read only when its entry is free
  logic send_valid_r;
  logic [1:0] req_count;
  logic req_push_ready;
  logic req_pop;
  req_beat_t req_push;
  req_beat_t req_out;

  assign req_pop = o_req_tvalid && i_req_tready;
  // the first beat is read while the checksums are folded, and lands after them
  assign send_read = ((state_r == BUILD_FOLD) || (state_r == BUILD_SEND)) &&
      ((3'(req_count) + 3'(send_valid_r) - 3'(req_pop)) < 3'd2);
  assign req_push = '{
          data: beat,
          keep: beat_keep,
          last: (data_beat_r == last_beat_r),
          dest: cfg_r.egress_port
      };

  dfh_fifo #(
      .WIDTH($bits(req_beat_t)),
      .DEPTH(2)
  ) u_req_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(send_valid_r),
      .o_push_ready(req_push_ready),
      .i_push_data (req_push),
      .o_pop_valid (o_req_tvalid),
      .i_pop_ready (i_req_tready),
      .o_pop_data  (req_out),
      .o_count     (req_count)
  );

  assign o_req_tdata = req_out.data;
  assign o_req_tkeep = req_out.keep;
  assign o_req_tlast = req_out.last;
  assign o_req_tdest = req_out.dest;

  always_ff @(posedge i_clk) begin
    case (state_r)
      BUILD_IDLE: begin
        record_r <= i_job;
      end
      BUILD_FETCH: begin
        bounds_r <= i_bounds;
        info_r <= i_info;
        cursor_r <= unwritten_r[record_r] ? i_info.cursor : cursor_rd_data;
        restart_r <= i_rec_restart[record_r];
        cfg_r <= i_sessions[i_info.session];
      end
      BUILD_PREP: begin
        seq_r <= (restart_r || (cursor_r < bounds_r.start)) ? bounds_r.start : cursor_r;
        max_count_r <= max_count;
      end
      BUILD_SPAN: begin
        more_r <= (bounds_r.end_seq > seq_r);
        remaining_r <= bounds_r.end_seq - seq_r;
        limit_r <= seq_r + SEQ_W'(max_count_r);
      end
      BUILD_DECIDE: begin
        count_r <= count;
      end
      default: ;
    endcase
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BUILD_IDLE;
      read_beat_r <= '0;
      data_beat_r <= '0;
      send_valid_r <= 1'b0;
    end else begin
      send_valid_r <= send_read;
      if (send_read) begin
        data_beat_r <= read_beat_r;
        read_beat_r <= read_beat_r + 1'b1;
      end
      case (state_r)
        BUILD_IDLE: begin
          if (take && take_live) state_r <= BUILD_FETCH;
        end
        BUILD_FETCH: state_r <= BUILD_PREP;
        BUILD_PREP: state_r <= BUILD_SPAN;
        BUILD_SPAN: state_r <= BUILD_DECIDE;
        BUILD_DECIDE: begin
          state_r <= send ? BUILD_SCAN : BUILD_IDLE;
          data_beat_r <= '0;
        end
        BUILD_SCAN: begin
          if (data_beat_r == last_beat_r) begin
            state_r <= BUILD_SUM;
          end else begin
            data_beat_r <= data_beat_r + 1'b1;
          end
        end
        BUILD_SUM: begin
          state_r <= BUILD_FOLD;
          read_beat_r <= '0;
        end
        BUILD_FOLD, BUILD_SEND: begin
          // the last beat is placed from the ram in the first idle cycle
          if (send_read && (read_beat_r == last_beat_r)) begin
            state_r <= BUILD_IDLE;
          end else begin
            state_r <= BUILD_SEND;
          end
        end
        default: state_r <= BUILD_IDLE;
      endcase
    end
  end

  assign o_busy = (state_r != BUILD_IDLE) || send_valid_r || o_req_tvalid;

`ifndef SYNTHESIS
  property p_req_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_req_tvalid && !i_req_tready) |=> o_req_tvalid && $stable(
        {o_req_tdata, o_req_tkeep, o_req_tlast, o_req_tdest}
    );
  endproperty
  a_req_stable :
  assert property (p_req_stable);

  property p_keep_contiguous;
    @(posedge i_clk) disable iff (!i_rst_n) o_req_tvalid |-> (o_req_tkeep[0] &&
        ((o_req_tkeep & (o_req_tkeep + 1'b1)) == '0) && (o_req_tlast || (o_req_tkeep == '1)));
  endproperty
  a_keep_contiguous :
  assert property (p_keep_contiguous);

  property p_token_spent;
    @(posedge i_clk) disable iff (!i_rst_n) send |-> token_ok;
  endproperty
  a_token_spent :
  assert property (p_token_spent);

  property p_count_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) send |-> ((count != '0) && (count <= max_count) &&
        (SEQ_W'(count) <= remaining_r));
  endproperty
  a_count_in_range :
  assert property (p_count_in_range);

  // every read beat finds its entry free
  property p_beat_room;
    @(posedge i_clk) disable iff (!i_rst_n) send_valid_r |-> req_push_ready;
  endproperty
  a_beat_room :
  assert property (p_beat_room);

  // a cursor read from the ram was written for the record's current gap
  int unsigned gap_count_r[NUM_GAP_RECORDS];
  int unsigned cursor_gap_r[NUM_GAP_RECORDS];
  int unsigned read_gap_r;
  logic read_ram_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int record = 0; record < NUM_GAP_RECORDS; record++) begin
        gap_count_r[record]  <= 1;
        cursor_gap_r[record] <= 0;
      end
    end else begin
      if (cursor_wr_en) cursor_gap_r[record_r] <= gap_count_r[record_r];
      if (i_info_write) gap_count_r[i_bounds_record] <= gap_count_r[i_bounds_record] + 1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) read_gap_r <= cursor_gap_r[i_job];
    if (state_r == BUILD_FETCH) read_ram_r <= !unwritten_r[record_r];
  end

  property p_cursor_of_gap;
    @(posedge i_clk) disable iff (!i_rst_n) ((state_r == BUILD_DECIDE) && !drop && !retaken_r &&
        !restart_r && read_ram_r) |-> (read_gap_r == gap_count_r[record_r]);
  endproperty
  a_cursor_of_gap :
  assert property (p_cursor_of_gap);

  // the row read for a beat is the session's own
  property p_row_held;
    @(posedge i_clk) disable iff (!i_rst_n) ((state_r == BUILD_SCAN) || send_valid_r) |-> $past(
        o_tpl_rd_en
    ) && ($past(
        o_tpl_rd_session
    ) == info_r.session);
  endproperty
  a_row_held :
  assert property (p_row_held);
`endif

endmodule
