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

    // record rams
    output logic                        o_rec_rd_en,
    output logic        [GAP_REC_W-1:0] o_rec_rd_addr,
    input  rec_bounds_t                 i_bounds,
    input  rec_info_t                   i_info,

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

  localparam int WORDS = TEMPLATE_BYTES / 2;
  localparam int PART_WORDS = 4;
  localparam int PARTS = WORDS / PART_WORDS;
  localparam int SUM_W = 24;
  localparam int BEAT_BYTES = REQ_DATA_W / 8;
  localparam logic [15:0] PROTOCOL_UDP = 16'd17;

  typedef enum logic [3:0] {
    BUILD_IDLE   = 4'd0,
    BUILD_FETCH  = 4'd1,
    BUILD_PREP   = 4'd2,
    BUILD_SPAN   = 4'd3,
    BUILD_DECIDE = 4'd4,
    BUILD_FRAME  = 4'd5,
    BUILD_SUM    = 4'd6,
    BUILD_TOTAL  = 4'd7,
    BUILD_MERGE  = 4'd8,
    BUILD_FOLD   = 4'd9,
    BUILD_SEND   = 4'd10
  } build_e;

  typedef logic [TEMPLATE_BYTES-1:0][7:0] frame_t;

  build_e state_r;
  logic [GAP_REC_W-1:0] record_r;
  rec_bounds_t bounds_r;
  rec_info_t info_r;
  // reserved bits and the timer fields of the session are not read here
  /* verilator lint_off UNUSEDSIGNAL */
  session_cfg_t cfg_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic restart_r;
  logic [SEQ_W-1:0] cursor_r;
  logic [SEQ_W-1:0] seq_r;
  logic [SEQ_W-1:0] remaining_r;
  logic more_r;
  logic [31:0] count_r;
  frame_t frame_r;
  logic [FRAME_LEN_W-1:0] len_r;
  logic [FRAME_LEN_W-1:0] ip_offset_r;
  logic [FRAME_LEN_W-1:0] udp_offset_r;
  logic [5:0] ip_len_r;
  logic [PARTS-1:0][SUM_W-1:0] ip_part_r;
  logic [PARTS-1:0][SUM_W-1:0] udp_part_r;
  logic [3:0][15:0] pseudo_word_r;
  logic [15:0] udp_len_r;
  logic [1:0][SUM_W-1:0] ip_half_r;
  logic [1:0][SUM_W-1:0] udp_half_r;
  logic [1:0][SUM_W-1:0] pseudo_half_r;
  logic [SUM_W-1:0] ip_total_r;
  logic [SUM_W-1:0] udp_total_r;
  logic [BEATS_W-1:0] beat_r;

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

  // decision on the fetched job
  logic drop;
  logic finish;
  logic defer;
  logic [31:0] max_count;
  logic [31:0] count;

  always_comb begin
    max_count = (cfg_r.max_count == '0) ? 32'd1 : cfg_r.max_count;
    count = (remaining_r < SEQ_W'(max_count)) ? 32'(remaining_r) : max_count;
    drop = !i_rec_valid[record_r] || !i_rec_want[record_r];
    finish = !drop && (!cfg_r.enable || !more_r);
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
    cursor_wr_data = seq_r + SEQ_W'(count);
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
      end else if (finish && !i_rec_restart[record_r]) begin
        o_job_ack.clear_pending = 1'b1;
        o_job_ack.clear_want = 1'b1;
      end else if (finish || defer) begin
        // an expiry since the fetch asks for another pass, so the job goes round again
        o_requeue_valid = 1'b1;
        cursor_wr_en = 1'b1;
        cursor_wr_data = seq_r;
      end else begin
        cursor_wr_en = 1'b1;
        if (((info_r.mode != RECOVERY_SNAPSHOT) && (remaining_r > SEQ_W'(count))) || i_rec_restart[record_r]) begin
          o_requeue_valid = 1'b1;
        end else begin
          o_job_ack.clear_pending = 1'b1;
          o_job_ack.clear_want = 1'b1;
        end
      end
    end
  end

  assign o_tpl_rd_en = send;
  assign o_tpl_rd_session = info_r.session;

  // request frame from the template
  frame_t frame;
  logic [FRAME_LEN_W-1:0] len;
  logic [FRAME_LEN_W-1:0] ip_offset;
  logic [FRAME_LEN_W-1:0] udp_offset;
  logic [5:0] ip_len;

  always_comb begin
    frame_t template_bytes;
    logic [15:0] total_len;
    logic [15:0] udp_len;
    template_bytes = frame_t'(i_tpl_data);
    frame = template_bytes;
    len = (cfg_r.template_len > FRAME_LEN_W'(TEMPLATE_BYTES)) ? FRAME_LEN_W'(TEMPLATE_BYTES) :
        ((cfg_r.template_len == '0) ? FRAME_LEN_W'(1) : cfg_r.template_len);
    ip_offset = FRAME_LEN_W'(cfg_r.ip_offset);
    ip_len = {template_bytes[cfg_r.ip_offset][3:0], 2'b00};
    udp_offset = ip_offset + FRAME_LEN_W'(ip_len);
    total_len = 16'(len) - 16'(ip_offset);
    udp_len = 16'(len) - 16'(udp_offset);

    // session id, then sequence and count
    if (cfg_r.insert_id) begin
      for (int index = 0; index < SESSION_ID_BYTES; index++) begin
        if ((index < int'(cfg_r.id_len)) && (int'(cfg_r.id_offset) + index < TEMPLATE_BYTES)) begin
          frame[int'(cfg_r.id_offset)+index] = info_r.session_id[8*index+:8];
        end
      end
    end
    for (int index = 0; index < 8; index++) begin
      int width;
      width = cfg_r.seq_64 ? 8 : 4;
      if ((index < width) && (int'(cfg_r.seq_offset) + index < TEMPLATE_BYTES)) begin
        frame[int'(cfg_r.seq_offset)+index] =
            cfg_r.seq_big_endian ? seq_r[8*(width-1-index)+:8] : seq_r[8*index+:8];
      end
    end
    for (int index = 0; index < 4; index++) begin
      int width;
      width = cfg_r.count_32 ? 4 : 2;
      if ((index < width) && (int'(cfg_r.count_offset) + index < TEMPLATE_BYTES)) begin
        frame[int'(cfg_r.count_offset)+index] =
            cfg_r.count_big_endian ? count_r[8*(width-1-index)+:8] : count_r[8*index+:8];
      end
    end

    // lengths, reply port and cleared checksums, in network order
    for (int index = 0; index < TEMPLATE_BYTES; index++) begin
      if (index == int'(ip_offset) + 2) frame[index] = total_len[15:8];
      if (index == int'(ip_offset) + 3) frame[index] = total_len[7:0];
      if ((index == int'(ip_offset) + 10) || (index == int'(ip_offset) + 11)) frame[index] = '0;
      if (index == int'(udp_offset)) frame[index] = info_r.reply_port[15:8];
      if (index == int'(udp_offset) + 1) frame[index] = info_r.reply_port[7:0];
      if (index == int'(udp_offset) + 4) frame[index] = udp_len[15:8];
      if (index == int'(udp_offset) + 5) frame[index] = udp_len[7:0];
      if ((index == int'(udp_offset) + 6) || (index == int'(udp_offset) + 7)) frame[index] = '0;
      if (index >= int'(len)) frame[index] = '0;
    end
  end

  // checksum words
  function automatic logic [15:0] word_at(input frame_t bytes, input int index);
    return (index + 1 < TEMPLATE_BYTES) ? {bytes[index], bytes[index+1]} : 16'h0000;
  endfunction

  // two end-around carries are enough for a sum below 2^24
  function automatic logic [15:0] fold(input logic [SUM_W-1:0] sum);
    logic [16:0] once;
    once = 17'(sum[15:0]) + 17'(sum[SUM_W-1:16]);
    return once[15:0] + 16'(once[16]);
  endfunction

  always_ff @(posedge i_clk) begin
    case (state_r)
      BUILD_IDLE: begin
        record_r <= i_job;
      end
      BUILD_FETCH: begin
        bounds_r <= i_bounds;
        info_r <= i_info;
        cursor_r <= cursor_rd_data;
        restart_r <= i_rec_restart[record_r];
        cfg_r <= i_sessions[i_info.session];
      end
      BUILD_PREP: begin
        seq_r <= (restart_r || (cursor_r < bounds_r.start)) ? bounds_r.start : cursor_r;
      end
      BUILD_SPAN: begin
        more_r <= (bounds_r.end_seq > seq_r);
        remaining_r <= bounds_r.end_seq - seq_r;
      end
      BUILD_DECIDE: begin
        count_r <= count;
      end
      BUILD_FRAME: begin
        frame_r <= frame;
        len_r <= len;
        ip_offset_r <= ip_offset;
        udp_offset_r <= udp_offset;
        ip_len_r <= ip_len;
      end
      BUILD_SUM: begin
        for (int part = 0; part < PARTS; part++) begin
          logic [PART_WORDS-1:0][SUM_W-1:0] ip_terms;
          logic [PART_WORDS-1:0][SUM_W-1:0] udp_terms;
          for (int slot = 0; slot < PART_WORDS; slot++) begin
            int word;
            word = part * PART_WORDS + slot;
            ip_terms[slot] = '0;
            udp_terms[slot] = '0;
            if ((2 * word >= int'(ip_offset_r)) && (2 * word < int'(ip_offset_r) + int'(ip_len_r))) begin
              ip_terms[slot] = SUM_W'(word_at(frame_r, 2 * word));
            end
            if ((2 * word >= int'(udp_offset_r)) && (2 * word < int'(len_r))) begin
              udp_terms[slot] = SUM_W'(word_at(frame_r, 2 * word));
            end
          end
          ip_part_r[part]  <= (ip_terms[0] + ip_terms[1]) + (ip_terms[2] + ip_terms[3]);
          udp_part_r[part] <= (udp_terms[0] + udp_terms[1]) + (udp_terms[2] + udp_terms[3]);
        end
        for (int index = 0; index < 4; index++) begin
          pseudo_word_r[index] <= word_at(frame_r, int'(ip_offset_r) + 12 + 2 * index);
        end
        udp_len_r <= 16'(len_r) - 16'(udp_offset_r);
      end
      BUILD_TOTAL: begin
        for (int half = 0; half < 2; half++) begin
          ip_half_r[half] <= (ip_part_r[4*half] + ip_part_r[4*half+1]) +
              (ip_part_r[4*half+2] + ip_part_r[4*half+3]);
          udp_half_r[half] <= (udp_part_r[4*half] + udp_part_r[4*half+1]) +
              (udp_part_r[4*half+2] + udp_part_r[4*half+3]);
        end
        pseudo_half_r[0] <= (SUM_W'(pseudo_word_r[0]) + SUM_W'(pseudo_word_r[1])) +
            (SUM_W'(pseudo_word_r[2]) + SUM_W'(pseudo_word_r[3]));
        pseudo_half_r[1] <= SUM_W'(PROTOCOL_UDP) + SUM_W'(udp_len_r);
      end
      BUILD_MERGE: begin
        ip_total_r  <= ip_half_r[0] + ip_half_r[1];
        udp_total_r <= (udp_half_r[0] + udp_half_r[1]) + (pseudo_half_r[0] + pseudo_half_r[1]);
      end
      BUILD_FOLD: begin
        logic [15:0] ip_checksum;
        logic [15:0] udp_checksum;
        ip_checksum  = ~fold(ip_total_r);
        udp_checksum = ~fold(udp_total_r);
        // a computed zero is sent as all ones, since zero means no checksum
        if (udp_checksum == '0) udp_checksum = '1;
        for (int index = 0; index < TEMPLATE_BYTES; index++) begin
          if (index == int'(ip_offset_r) + 10) frame_r[index] <= ip_checksum[15:8];
          if (index == int'(ip_offset_r) + 11) frame_r[index] <= ip_checksum[7:0];
          if (index == int'(udp_offset_r) + 6) frame_r[index] <= udp_checksum[15:8];
          if (index == int'(udp_offset_r) + 7) frame_r[index] <= udp_checksum[7:0];
        end
      end
      default: ;
    endcase
  end

  // control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= BUILD_IDLE;
      beat_r  <= '0;
    end else begin
      case (state_r)
        BUILD_IDLE: begin
          if (take && take_live) state_r <= BUILD_FETCH;
        end
        BUILD_FETCH:  state_r <= BUILD_PREP;
        BUILD_PREP:   state_r <= BUILD_SPAN;
        BUILD_SPAN:   state_r <= BUILD_DECIDE;
        BUILD_DECIDE: state_r <= send ? BUILD_FRAME : BUILD_IDLE;
        BUILD_FRAME:  state_r <= BUILD_SUM;
        BUILD_SUM:    state_r <= BUILD_TOTAL;
        BUILD_TOTAL:  state_r <= BUILD_MERGE;
        BUILD_MERGE:  state_r <= BUILD_FOLD;
        BUILD_FOLD: begin
          state_r <= BUILD_SEND;
          beat_r  <= '0;
        end
        BUILD_SEND: begin
          if (i_req_tready) begin
            if (o_req_tlast) begin
              state_r <= BUILD_IDLE;
            end else begin
              beat_r <= beat_r + 1'b1;
            end
          end
        end
        default: state_r <= BUILD_IDLE;
      endcase
    end
  end

  // request stream
  always_comb begin
    logic [FRAME_LEN_W:0] beat_start;
    beat_start   = (FRAME_LEN_W + 1)'(beat_r) * (FRAME_LEN_W + 1)'(BEAT_BYTES);
    o_req_tvalid = (state_r == BUILD_SEND);
    o_req_tdata  = frame_r[BEAT_BYTES*beat_r+:BEAT_BYTES];
    for (int index = 0; index < BEAT_BYTES; index++) begin
      o_req_tkeep[index] = (beat_start + (FRAME_LEN_W + 1)'(index)) < (FRAME_LEN_W + 1)'(len_r);
    end
    o_req_tlast = (beat_start + (FRAME_LEN_W + 1)'(BEAT_BYTES)) >= (FRAME_LEN_W + 1)'(len_r);
    o_req_tdest = cfg_r.egress_port;
  end

  assign o_busy = (state_r != BUILD_IDLE);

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
`endif

endmodule
