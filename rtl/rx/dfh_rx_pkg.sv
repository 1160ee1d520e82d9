package dfh_rx_pkg;
  import dfh_pkg::*;

  localparam int BEAT_BYTES = MAC_KEEP_W;
  localparam int BEAT_WORDS = BEAT_BYTES / 2;
  localparam int QUARTERS = ROW_W / MAC_DATA_W;
  localparam int BEAT_INDEX_W = 10;
  localparam int CHUNK_INDEX_W = BEAT_INDEX_W;
  localparam int FRAME_LEN_W = BEAT_INDEX_W + 5;
  localparam int IP_END_W = 17;
  localparam int HDR_OFFSET_W = 7;
  localparam int ROW_COUNT_W = 8;
  localparam int ROW_PTR_W = RX_ROW_ADDR_W + 1;
  localparam int DESC_ADDR_W = 8;
  localparam int DESC_PTR_W = DESC_ADDR_W + 1;
  localparam int BEAT_SUM_W = 20;
  localparam int ACC_W = 32;

  // beats held while the gated stages wake, and the cycles their pipeline needs to drain
  localparam int HOLD_BEATS = 4;
  localparam int HOLD_PTR_W = 3;
  localparam int DRAIN_CYCLES = 8;
  localparam int DRAIN_COUNT_W = 4;

  localparam int MIN_FRAME_BYTES = 60;
  localparam int ETH_HDR_BYTES = 14;
  localparam int UDP_HDR_BYTES = 8;
  localparam logic [15:0] ETHERTYPE_IPV4 = 16'h0800;
  localparam logic [15:0] TPID_CTAG = 16'h8100;
  localparam logic [15:0] TPID_STAG = 16'h88A8;
  localparam logic [7:0] IP_PROTO_UDP = 8'd17;

  // one beat of the mac stream as it arrived, with the time and init state of its cycle
  typedef struct packed {
    logic                  init_done;
    logic [TIME_W-1:0]     time_ns;
    logic                  user;
    logic                  last;
    logic [MAC_KEEP_W-1:0] keep;
    logic [MAC_DATA_W-1:0] data;
  } mac_beat_t;

  // one beat after parsing, with the frame geometry known so far
  typedef struct packed {
    logic                     sof;
    logic                     last;
    logic [BEAT_INDEX_W-1:0]  index;
    logic [MAC_DATA_W-1:0]    data;
    logic [1:0]               vlans;
    logic [3:0]               ihl;
    logic [HDR_OFFSET_W-1:0]  udp_start;
    logic [IP_END_W-1:0]      ip_end;
    logic [HDR_OFFSET_W-1:0]  payload_start;
    logic [CHUNK_INDEX_W-1:0] last_chunk;
    logic [ROW_COUNT_W-1:0]   rows;
    logic                     payload_ok;
    logic [16:0]              pseudo_sum;
  } beat_t;

  // header fields of one frame, complete at its last beat
  typedef struct packed {
    logic                   init_discard;
    logic                   fcs_bad;
    logic [1:0]             vlans;
    logic [15:0]            ethertype;
    logic [3:0]             version;
    logic [3:0]             ihl;
    logic [15:0]            total_len;
    logic [15:0]            flags_frag;
    logic [7:0]             protocol;
    logic [31:0]            src_ip;
    logic [31:0]            dst_ip;
    logic [15:0]            dst_port;
    logic [15:0]            udp_len;
    logic [15:0]            udp_checksum;
    logic [FRAME_LEN_W-1:0] frame_len;
    logic [TIME_W-1:0]      timestamp;
  } frame_t;

  // realigned payload of one beat, at most a regular chunk and the final flush
  typedef struct packed {
    logic                     regular_valid;
    logic                     flush_valid;
    logic                     last;
    logic [CHUNK_INDEX_W-1:0] regular_index;
    logic [CHUNK_INDEX_W-1:0] flush_index;
    logic [CHUNK_INDEX_W-1:0] last_chunk;
    logic [ROW_COUNT_W-1:0]   rows;
    logic [MAC_DATA_W-1:0]    regular_data;
    logic [MAC_DATA_W-1:0]    flush_data;
  } chunk_t;

  // summary fields kept in the descriptor queue
  typedef struct packed {
    logic [31:0]       src_ip;
    logic [31:0]       dst_ip;
    logic [15:0]       dst_port;
    logic [LEN_W-1:0]  payload_len;
    logic [TIME_W-1:0] timestamp;
  } sum_fields_t;

  // frame outcome before the checksums and the queue room are known
  typedef struct packed {
    logic                    init_discard;
    logic                    fcs_bad;
    logic                    not_udp;
    logic                    length_bad;
    logic                    fragment;
    logic                    udp_checksum_zero;
    logic [ROW_COUNT_W-1:0]  rows;
    logic [WINDOW_BYTES-1:0] window_mask;
    sum_fields_t             fields;
  } verdict_t;

  // descriptor queue entry
  typedef struct packed {
    logic [RX_ROW_ADDR_W-1:0] first_row;
    sum_fields_t              fields;
  } desc_t;

  // payload row on its way out
  typedef struct packed {
    logic             hold;
    logic [TAG_W-1:0] tag;
    logic             last;
  } out_meta_t;

  typedef struct packed {
    out_meta_t        meta;
    logic [ROW_W-1:0] data;
  } out_row_t;

  function automatic logic [WINDOW_BYTES-1:0] byte_mask(input logic [LEN_W-1:0] length);
    byte_mask = '0;
    for (int i = 0; i < WINDOW_BYTES; i++) begin
      byte_mask[i] = (LEN_W'(i) < length);
    end
  endfunction

  function automatic logic [ROW_W-1:0] expand_mask(input logic [WINDOW_BYTES-1:0] mask);
    for (int i = 0; i < WINDOW_BYTES; i++) begin
      expand_mask[8*i+:8] = {8{mask[i]}};
    end
  endfunction

endpackage
