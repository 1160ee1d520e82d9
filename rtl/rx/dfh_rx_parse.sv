module dfh_rx_parse
  import dfh_pkg::*;
  import dfh_rx_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic      i_in_valid,
    input mac_beat_t i_in_beat,

    output logic   o_beat_valid,
    output beat_t  o_beat,
    output frame_t o_frame
);

  // beat from the input stage
  logic                  in_valid;
  logic [MAC_DATA_W-1:0] in_data;
  logic [MAC_KEEP_W-1:0] in_keep;
  logic                  in_last;
  logic                  in_user;
  logic                  in_init_done;
  logic [    TIME_W-1:0] in_time;

  assign in_valid     = i_in_valid;
  assign in_data      = i_in_beat.data;
  assign in_keep      = i_in_beat.keep;
  assign in_last      = i_in_beat.last;
  assign in_user      = i_in_beat.user;
  assign in_init_done = i_in_beat.init_done;
  assign in_time      = i_in_beat.time_ns;

  // frame position
  logic                    expect_sof_r;
  logic [BEAT_INDEX_W-1:0] next_index_r;
  logic                    sof;
  logic [BEAT_INDEX_W-1:0] index;

  assign sof   = expect_sof_r;
  assign index = sof ? '0 : next_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expect_sof_r <= 1'b1;
      next_index_r <= '0;
    end else if (in_valid) begin
      expect_sof_r <= in_last;
      if (index != '1) begin
        next_index_r <= index + 1'b1;
      end else begin
        next_index_r <= index;
      end
    end
  end

  // header fields
  frame_t        frame_r;
  frame_t        frame_nxt;
  logic          outer_tag_r;
  logic          outer_tag_nxt;
  logic   [15:0] words         [BEAT_WORDS];
  logic   [ 1:0] vlans;
  logic   [ 6:0] l3_word;
  logic   [ 6:0] udp_word;
  logic   [ 4:0] keep_count;

  always_comb begin
    for (int j = 0; j < BEAT_WORDS; j++) begin
      words[j] = {in_data[16*j+:8], in_data[16*j+8+:8]};
    end
  end

  function automatic logic is_tpid(input logic [15:0] word);
    is_tpid = (word == TPID_CTAG) || (word == TPID_STAG);
  endfunction

  function automatic logic word_hit(input logic [BEAT_INDEX_W-1:0] beat_index,
                                    input logic [6:0] word_index);
    word_hit = (beat_index == BEAT_INDEX_W'(word_index >> 3));
  endfunction

  always_comb begin
    keep_count = '0;
    for (int i = 0; i < MAC_KEEP_W; i++) begin
      keep_count = keep_count + 5'(in_keep[i]);
    end
  end

  always_comb begin
    frame_nxt = sof ? '0 : frame_r;
    if (sof) begin
      frame_nxt.init_discard = !in_init_done;
      frame_nxt.timestamp    = in_time;
    end

    // vlan tags, the outer one from beat 0 and the inner one from beat 1
    vlans = frame_r.vlans;
    outer_tag_nxt = outer_tag_r;
    if (index == 0) begin
      outer_tag_nxt = is_tpid(words[6]);
      vlans = {1'b0, outer_tag_nxt};
    end else if (index == 1) begin
      vlans = outer_tag_r ? (is_tpid(words[0]) ? 2'd2 : 2'd1) : 2'd0;
    end
    frame_nxt.vlans = vlans;
    l3_word = 7'(ETH_HDR_BYTES / 2) + {4'd0, vlans, 1'b0};

    if (word_hit(index, l3_word - 7'd1)) begin
      frame_nxt.ethertype = words[l3_word[2:0]-3'd1];
    end
    if (word_hit(index, l3_word)) begin
      frame_nxt.version = words[l3_word[2:0]][15:12];
      frame_nxt.ihl     = words[l3_word[2:0]][11:8];
    end
    if (word_hit(index, l3_word + 7'd1)) begin
      frame_nxt.total_len = words[l3_word[2:0]+3'd1];
    end
    if (word_hit(index, l3_word + 7'd3)) begin
      frame_nxt.flags_frag = words[l3_word[2:0]+3'd3];
    end
    if (word_hit(index, l3_word + 7'd4)) begin
      frame_nxt.protocol = words[l3_word[2:0]+3'd4][7:0];
    end
    if (word_hit(index, l3_word + 7'd6)) begin
      frame_nxt.src_ip[31:16] = words[l3_word[2:0]+3'd6];
    end
    if (word_hit(index, l3_word + 7'd7)) begin
      frame_nxt.src_ip[15:0] = words[l3_word[2:0]+3'd7];
    end
    if (word_hit(index, l3_word + 7'd8)) begin
      frame_nxt.dst_ip[31:16] = words[l3_word[2:0]];
    end
    if (word_hit(index, l3_word + 7'd9)) begin
      frame_nxt.dst_ip[15:0] = words[l3_word[2:0]+3'd1];
    end

    // udp header lies at beat 2 or later, where vlans and ihl are registered
    udp_word = 7'(ETH_HDR_BYTES / 2) + {4'd0, frame_r.vlans, 1'b0} + {2'd0, frame_r.ihl, 1'b0};
    if (index >= 2) begin
      if (word_hit(index, udp_word + 7'd1)) begin
        frame_nxt.dst_port = words[udp_word[2:0]+3'd1];
      end
      if (word_hit(index, udp_word + 7'd2)) begin
        frame_nxt.udp_len = words[udp_word[2:0]+3'd2];
      end
      if (word_hit(index, udp_word + 7'd3)) begin
        frame_nxt.udp_checksum = words[udp_word[2:0]+3'd3];
      end
    end

    if (in_last) begin
      frame_nxt.fcs_bad   = in_user;
      frame_nxt.frame_len = {index, 4'd0} + FRAME_LEN_W'(keep_count);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_r     <= '0;
      outer_tag_r <= 1'b0;
    end else if (in_valid) begin
      frame_r     <= frame_nxt;
      outer_tag_r <= outer_tag_nxt;
    end
  end

  // payload geometry from the registered fields, used from beat 2 on
  logic [HDR_OFFSET_W-1:0] l3_start;
  logic [HDR_OFFSET_W-1:0] udp_start;
  logic [            17:0] udp_len_calc;
  logic [            17:0] payload_calc;
  logic                    payload_ok;
  logic [            13:0] payload_len;
  logic [            16:0] pseudo_sum;

  always_comb begin
    l3_start = HDR_OFFSET_W'(ETH_HDR_BYTES) + {3'd0, frame_r.vlans, 2'd0};
    udp_start = l3_start + {1'b0, frame_r.ihl, 2'd0};
    udp_len_calc = {2'd0, frame_r.total_len} - {12'd0, frame_r.ihl, 2'd0};
    payload_calc = udp_len_calc - 18'(UDP_HDR_BYTES);
    payload_ok   = (frame_r.ihl >= 4'd5) && !payload_calc[17] && (payload_calc != '0)
        && (payload_calc <= 18'(MAX_PAYLOAD_BYTES));
    payload_len = payload_calc[13:0];
    pseudo_sum = 17'(IP_PROTO_UDP) + {1'b0, udp_len_calc[15:0]};
  end

  // beat register
  beat_t beat_r;
  logic  beat_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
    end else begin
      beat_valid_r <= in_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid) begin
      beat_r.sof           <= sof;
      beat_r.last          <= in_last;
      beat_r.index         <= index;
      beat_r.data          <= in_data;
      beat_r.vlans         <= frame_nxt.vlans;
      beat_r.ihl           <= frame_nxt.ihl;
      beat_r.udp_start     <= udp_start;
      beat_r.ip_end        <= IP_END_W'(l3_start) + IP_END_W'(frame_r.total_len);
      beat_r.payload_start <= udp_start + HDR_OFFSET_W'(UDP_HDR_BYTES);
      beat_r.last_chunk    <= CHUNK_INDEX_W'((payload_len - 14'd1) >> 4);
      beat_r.rows          <= ROW_COUNT_W'((payload_len + 14'd63) >> 6);
      beat_r.payload_ok    <= payload_ok && (index >= 2);
      beat_r.pseudo_sum    <= pseudo_sum;
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat       = beat_r;
  assign o_frame      = frame_r;

endmodule
