module dfh_rx_check
  import dfh_pkg::*;
  import dfh_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic   i_beat_valid,
    input beat_t  i_beat,
    input frame_t i_frame,

    // realigned payload to the row store
    output logic   o_chunk_valid,
    output chunk_t o_chunk,

    // per-frame results of the row store, sampled when o_frame_done is high
    output logic                     o_frame_done,
    input  logic                     i_frame_wrote,
    input  logic [RX_ROW_ADDR_W-1:0] i_frame_first_row,
    input  logic                     i_room_fail,
    input  logic                     i_desc_room,

    // outcome, one cycle per frame
    output logic                                o_accept,
    output logic                                o_rewind,
    output logic        [    RX_ROW_ADDR_W-1:0] o_rewind_row,
    output sum_fields_t                         o_fields,
    output logic        [      ROW_COUNT_W-1:0] o_rows,
    output logic        [     WINDOW_BYTES-1:0] o_window_mask,
    output logic        [NUM_PORT_COUNTERS-1:0] o_cnt_inc
);

  // checksum masks and realignment
  logic   [            15:0] words        [BEAT_WORDS];
  logic   [            15:0] ip_words     [BEAT_WORDS];
  logic   [            15:0] udp_words    [BEAT_WORDS];
  logic   [             4:0] l3_start;
  logic   [HDR_OFFSET_W-1:0] ip_hdr_end;
  logic   [  BEAT_BYTES-1:0] before_end;
  logic   [             2:0] start_beat;
  logic   [ MAC_DATA_W-1:16] prev_data_r;
  logic   [  MAC_DATA_W-1:0] regular_data;
  logic   [  MAC_DATA_W-1:0] flush_data;
  chunk_t                    chunk;

  always_comb begin
    l3_start   = 5'(ETH_HDR_BYTES) + {1'b0, i_beat.vlans, 2'd0};
    ip_hdr_end = HDR_OFFSET_W'(l3_start) + {1'b0, i_beat.ihl, 2'd0};
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      before_end[lane] = ({3'd0, i_beat.index} < i_beat.ip_end[IP_END_W-1:4])
          || (({3'd0, i_beat.index} == i_beat.ip_end[IP_END_W-1:4])
          && (4'(lane) < i_beat.ip_end[3:0]));
    end
    for (int j = 0; j < BEAT_WORDS; j++) begin
      logic [HDR_OFFSET_W-1:0] offset;
      logic                    near;
      logic                    in_ip;
      logic                    in_pseudo;
      logic                    in_udp;
      words[j] = {i_beat.data[16*j+:8], i_beat.data[16*j+8+:8]};
      offset = {i_beat.index[2:0], 3'(j), 1'b0};
      near = (i_beat.index < 8);
      in_ip = near && (offset >= HDR_OFFSET_W'(l3_start)) && (offset < ip_hdr_end);
      in_pseudo = near && (offset >= HDR_OFFSET_W'(l3_start) + 7'd12)
          && (offset < HDR_OFFSET_W'(l3_start) + 7'd20);
      in_udp = (i_beat.index >= 2) && (!near || (offset >= i_beat.udp_start));
      ip_words[j] = in_ip ? words[j] : '0;
      udp_words[j] = in_pseudo ? words[j] : '0;
      if (in_udp) begin
        udp_words[j][15:8] = before_end[2*j] ? words[j][15:8] : '0;
        udp_words[j][7:0]  = before_end[2*j+1] ? words[j][7:0] : '0;
      end
    end
  end

  // payload starts at 2 mod 4 in the frame, so four shifts cover every alignment
  always_comb begin
    case (i_beat.payload_start[3:2])
      2'd0: begin
        regular_data = {i_beat.data[0+:16], prev_data_r[127:16]};
        flush_data   = {16'd0, i_beat.data[127:16]};
      end
      2'd1: begin
        regular_data = {i_beat.data[0+:48], prev_data_r[127:48]};
        flush_data   = {48'd0, i_beat.data[127:48]};
      end
      2'd2: begin
        regular_data = {i_beat.data[0+:80], prev_data_r[127:80]};
        flush_data   = {80'd0, i_beat.data[127:80]};
      end
      default: begin
        regular_data = {i_beat.data[0+:112], prev_data_r[127:112]};
        flush_data   = {112'd0, i_beat.data[127:112]};
      end
    endcase
  end

  always_comb begin
    logic [BEAT_INDEX_W-1:0] start_index;
    start_beat = i_beat.payload_start[6:4];
    start_index = BEAT_INDEX_W'(start_beat);
    chunk.regular_index = i_beat.index - start_index - 1'b1;
    chunk.flush_index = i_beat.index - start_index;
    chunk.regular_valid = i_beat.payload_ok && (i_beat.index > start_index)
        && (chunk.regular_index <= i_beat.last_chunk);
    chunk.flush_valid   = i_beat.payload_ok && i_beat.last && (i_beat.index >= start_index)
        && (chunk.flush_index <= i_beat.last_chunk);
    chunk.last = i_beat.last;
    chunk.last_chunk = i_beat.last_chunk;
    chunk.rows = i_beat.rows;
    chunk.regular_data = regular_data;
    chunk.flush_data = flush_data;
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      prev_data_r <= i_beat.data[MAC_DATA_W-1:16];
    end
  end

  logic   chunk_valid_r;
  chunk_t chunk_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chunk_valid_r <= 1'b0;
    end else begin
      chunk_valid_r <= i_beat_valid && (chunk.regular_valid || chunk.flush_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      chunk_r <= chunk;
    end
  end

  assign o_chunk_valid = chunk_valid_r;
  assign o_chunk       = chunk_r;

  // checksum words, added in pairs
  localparam int PAIRS = BEAT_WORDS / 2;

  logic        mask_valid_r;
  logic        mask_sof_r;
  logic [16:0] ip_pairs_r   [PAIRS];
  logic [16:0] udp_pairs_r  [PAIRS];
  logic [16:0] pseudo_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mask_valid_r <= 1'b0;
    end else begin
      mask_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      mask_sof_r <= i_beat.sof;
      for (int pair = 0; pair < PAIRS; pair++) begin
        ip_pairs_r[pair]  <= {1'b0, ip_words[2*pair]} + {1'b0, ip_words[2*pair+1]};
        udp_pairs_r[pair] <= {1'b0, udp_words[2*pair]} + {1'b0, udp_words[2*pair+1]};
      end
      pseudo_r <= (i_beat.index == 2) ? i_beat.pseudo_sum : '0;
    end
  end

  // beat sums
  logic                  sum_valid_r;
  logic                  sum_sof_r;
  logic [BEAT_SUM_W-1:0] ip_sum_r;
  logic [BEAT_SUM_W-1:0] udp_sum_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_valid_r <= 1'b0;
    end else begin
      sum_valid_r <= mask_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mask_valid_r) begin
      sum_sof_r <= mask_sof_r;
      ip_sum_r  <= (BEAT_SUM_W'(ip_pairs_r[0]) + BEAT_SUM_W'(ip_pairs_r[1]))
          + (BEAT_SUM_W'(ip_pairs_r[2]) + BEAT_SUM_W'(ip_pairs_r[3]));
      udp_sum_r <= (BEAT_SUM_W'(udp_pairs_r[0]) + BEAT_SUM_W'(udp_pairs_r[1]))
          + (BEAT_SUM_W'(udp_pairs_r[2]) + BEAT_SUM_W'(udp_pairs_r[3])) + BEAT_SUM_W'(pseudo_r);
    end
  end

  // frame sums
  logic [ACC_W-1:0] ip_acc_r;
  logic [ACC_W-1:0] udp_acc_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ip_acc_r  <= '0;
      udp_acc_r <= '0;
    end else if (sum_valid_r) begin
      ip_acc_r  <= (sum_sof_r ? '0 : ip_acc_r) + ACC_W'(ip_sum_r);
      udp_acc_r <= (sum_sof_r ? '0 : udp_acc_r) + ACC_W'(udp_sum_r);
    end
  end

  // header checks at the last beat
  verdict_t        checks;
  logic     [16:0] ip_end;
  logic     [16:0] udp_len_calc;
  logic     [15:0] payload_calc;

  always_comb begin
    ip_end = 17'(ETH_HDR_BYTES) + {13'd0, i_frame.vlans, 2'd0} + {1'b0, i_frame.total_len};
    udp_len_calc = {1'b0, i_frame.total_len} - {11'd0, i_frame.ihl, 2'd0};
    payload_calc = i_frame.udp_len - 16'(UDP_HDR_BYTES);

    checks.init_discard = i_frame.init_discard;
    checks.fcs_bad = i_frame.fcs_bad;
    checks.not_udp = (i_frame.ethertype != ETHERTYPE_IPV4) || (i_frame.version != 4'd4)
        || (i_frame.protocol != IP_PROTO_UDP);
    checks.length_bad = (i_frame.frame_len < FRAME_LEN_W'(MIN_FRAME_BYTES))
        || (i_frame.ihl < 4'd5) || udp_len_calc[16]
        || ({2'd0, i_frame.frame_len} < ip_end)
        || (udp_len_calc[15:0] != i_frame.udp_len)
        || (i_frame.udp_len <= 16'(UDP_HDR_BYTES))
        || (payload_calc > 16'(MAX_PAYLOAD_BYTES));
    checks.fragment = i_frame.flags_frag[13] || (i_frame.flags_frag[12:0] != '0);
    checks.udp_checksum_zero = (i_frame.udp_checksum == '0);
    checks.fields.src_ip = i_frame.src_ip;
    checks.fields.dst_ip = i_frame.dst_ip;
    checks.fields.dst_port = i_frame.dst_port;
    checks.fields.payload_len = payload_calc[LEN_W-1:0];
    checks.fields.timestamp = i_frame.timestamp;
    checks.rows = ROW_COUNT_W'((payload_calc[LEN_W-1:0] + 14'd63) >> 6);
    checks.window_mask = byte_mask(payload_calc[LEN_W-1:0]);
  end

  // frame end, carried alongside the sums
  logic                         end_c_valid_r;
  logic                         end_d_valid_r;
  logic                         end_e_valid_r;
  verdict_t                     end_c_r;
  verdict_t                     end_d_r;
  verdict_t                     end_e_r;
  logic                         end_wrote_r;
  logic     [RX_ROW_ADDR_W-1:0] end_first_row_r;
  logic                         end_room_fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      end_c_valid_r <= 1'b0;
      end_d_valid_r <= 1'b0;
      end_e_valid_r <= 1'b0;
    end else begin
      end_c_valid_r <= i_beat_valid && i_beat.last;
      end_d_valid_r <= end_c_valid_r;
      end_e_valid_r <= end_d_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid && i_beat.last) begin
      end_c_r <= checks;
    end
    if (end_c_valid_r) begin
      end_d_r <= end_c_r;
    end
    if (end_d_valid_r) begin
      end_e_r         <= end_d_r;
      end_wrote_r     <= i_frame_wrote;
      end_first_row_r <= i_frame_first_row;
      end_room_fail_r <= i_room_fail;
    end
  end

  assign o_frame_done = end_d_valid_r;

  // verdict
  function automatic logic [15:0] fold(input logic [ACC_W-1:0] acc);
    logic [16:0] partial;
    partial = {1'b0, acc[15:0]} + {1'b0, acc[31:16]};
    fold = partial[15:0] + 16'(partial[16]);
  endfunction

  logic                         ip_checksum_bad;
  logic                         udp_checksum_bad;
  logic                         overflow;
  logic [NUM_PORT_COUNTERS-1:0] cause;

  always_comb begin
    ip_checksum_bad = (fold(ip_acc_r) != 16'hFFFF);
    udp_checksum_bad = !end_e_r.udp_checksum_zero && (fold(udp_acc_r) != 16'hFFFF);
    overflow = end_room_fail_r || !i_desc_room;
    cause = '0;
    if (end_e_r.init_discard) begin
      cause[PORT_CNT_INIT_DISCARD] = 1'b1;
    end else if (end_e_r.fcs_bad) begin
      cause[PORT_CNT_FCS] = 1'b1;
    end else if (end_e_r.not_udp) begin
      cause[PORT_CNT_NOT_UDP] = 1'b1;
    end else if (end_e_r.length_bad) begin
      cause[PORT_CNT_LENGTH] = 1'b1;
    end else if (end_e_r.fragment) begin
      cause[PORT_CNT_FRAGMENT] = 1'b1;
    end else if (ip_checksum_bad) begin
      cause[PORT_CNT_IP_CHECKSUM] = 1'b1;
    end else if (udp_checksum_bad) begin
      cause[PORT_CNT_UDP_CHECKSUM] = 1'b1;
    end else if (overflow) begin
      cause[PORT_CNT_OVERFLOW] = 1'b1;
    end
  end

  assign o_accept = end_e_valid_r && (cause == '0);
  assign o_rewind = end_e_valid_r && (cause != '0) && end_wrote_r;
  assign o_rewind_row = end_first_row_r;
  assign o_fields = end_e_r.fields;
  assign o_rows = end_e_r.rows;
  assign o_window_mask = end_e_r.window_mask;

  always_comb begin
    o_cnt_inc = end_e_valid_r ? cause : '0;
    o_cnt_inc[PORT_CNT_FRAMES] = i_beat_valid && i_beat.last;
  end

`ifndef SYNTHESIS
  property p_accept_has_rows;
    @(posedge i_clk) disable iff (!i_rst_n) o_accept |-> end_wrote_r;
  endproperty
  a_accept_has_rows :
  assert property (p_accept_has_rows);

  property p_one_cause;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        cause
    );
  endproperty
  a_one_cause :
  assert property (p_one_cause);
`endif

endmodule
