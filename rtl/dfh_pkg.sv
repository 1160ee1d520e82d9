package dfh_pkg;

  // block sizes
  localparam int NUM_PORTS = 8;
  localparam int PORT_W = 3;
  localparam int NUM_CHANNELS = 512;
  localparam int CHANNEL_W = 9;
  localparam int NUM_LINES = 4;
  localparam int LINE_W = 2;
  localparam int NUM_CLASSES = 4;
  localparam int CLASS_W = 2;
  localparam int NUM_RINGS = 16;
  localparam int RING_W = 4;
  localparam int NUM_DESCRIPTORS = 64;
  localparam int DESC_W = 6;
  localparam int NUM_SESSIONS = 16;
  localparam int SESSION_W = 4;
  localparam int GAPS_PER_CHANNEL = 4;
  localparam int NUM_GAP_RECORDS = 256;
  localparam int GAP_REC_W = 8;
  localparam int NUM_CTRL_ELEMS = 64;
  localparam int NUM_CELLS = 8192;
  localparam int CELL_W = 13;
  localparam int NUM_BANKS = 8;
  localparam int CHANNELS_PER_GROUP = 64;
  localparam int NUM_GROUPS = NUM_CHANNELS / CHANNELS_PER_GROUP;
  localparam int GROUP_W = 3;

  // widths
  localparam int SEQ_W = 64;
  localparam int TIME_W = 64;
  localparam int COUNT_W = 16;
  localparam int LEN_W = 14;
  localparam int MSG_LEN_W = 16;
  localparam int TAG_W = 8;
  localparam int SESSION_ID_BYTES = 16;
  localparam int SESSION_ID_W = 8 * SESSION_ID_BYTES;
  localparam int WINDOW_BYTES = 64;
  localparam int WINDOW_W = 8 * WINDOW_BYTES;
  localparam int OFFSET_W = 6;

  // streams
  localparam int MAC_DATA_W = 128;
  localparam int MAC_KEEP_W = MAC_DATA_W / 8;
  localparam int ROW_W = 512;
  localparam int ROW_BYTES = ROW_W / 8;
  localparam int OUT_DATA_W = 512;
  localparam int OUT_KEEP_W = OUT_DATA_W / 8;
  localparam int REQ_DATA_W = 128;
  localparam int REQ_KEEP_W = REQ_DATA_W / 8;

  // port fifo
  localparam int RX_FIFO_ROWS = 256;
  localparam int RX_ROW_ADDR_W = 8;
  localparam int RX_DESC_DEPTH = 256;
  localparam int MAX_PAYLOAD_BYTES = 9000;

  // host interfaces
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 6;
  localparam int AXI_MAX_OUTSTANDING = 64;
  localparam int CSR_ADDR_W = 20;
  localparam int CSR_DATA_W = 32;
  localparam int WATERMARK_W = 14;
  localparam int PMU_CONTROL_W = 2;
  localparam int PMU_IDLE_W = 16;
  localparam int NUM_IRQ = NUM_RINGS + 1;

  // initialization walk covers the largest table
  localparam int INIT_CYCLES = NUM_CELLS;

  // enumerations

  typedef enum logic [LINE_W-1:0] {
    LINE_A = 2'd0,
    LINE_B = 2'd1,
    LINE_RETRANS = 2'd2,
    LINE_SNAPSHOT = 2'd3
  } line_e;

  typedef enum logic [1:0] {
    ARB_FIRST_ARRIVAL = 2'd0,
    ARB_A_PRIMARY = 2'd1,
    ARB_SINGLE_LINE = 2'd2,
    ARB_RESERVED = 2'd3
  } arb_mode_e;

  typedef enum logic [1:0] {
    RECOVERY_MARK_LOST = 2'd0,
    RECOVERY_RETRANS   = 2'd1,
    RECOVERY_SNAPSHOT  = 2'd2,
    RECOVERY_RESERVED  = 2'd3
  } recovery_mode_e;

  typedef enum logic [1:0] {
    FIELD_1_BYTE  = 2'd0,
    FIELD_2_BYTES = 2'd1,
    FIELD_4_BYTES = 2'd2,
    FIELD_8_BYTES = 2'd3
  } field_width_e;

  typedef enum logic [1:0] {
    ACTION_DROP = 2'd0,
    ACTION_DELIVER = 2'd1,
    ACTION_HOLD = 2'd2,
    ACTION_RESERVED = 2'd3
  } action_e;

  // why the channel pipeline dropped a packet
  typedef enum logic [2:0] {
    DROP_NONE = 3'd0,
    DROP_LOOKUP_MISS = 3'd1,
    DROP_DISABLED = 3'd2,
    DROP_MALFORMED = 3'd3,
    DROP_DUPLICATE = 3'd4,
    DROP_STALE_SESSION = 3'd5,
    DROP_NO_ROOM = 3'd6,
    DROP_LINE_POLICY = 3'd7
  } drop_reason_e;

  // record type, byte 0 of every output record
  typedef enum logic [7:0] {
    REC_MESSAGE = 8'h01,
    REC_LOST = 8'h02,
    REC_SESSION_START = 8'h03
  } record_type_e;

  // record flags, byte 1 of every output record
  localparam int FLAG_SNAPSHOT = 0;
  localparam int FLAG_RECOVERED = 1;
  localparam int FLAG_SNAPSHOT_COVERED = 2;
  localparam int FLAG_MALFORMED = 3;
  localparam int FLAG_RING_OVERFLOW = 4;
  localparam int FLAG_GAP_BOUND = 5;
  localparam int FLAG_SESSION_END = 6;
  localparam int FLAG_QUIESCE = 7;

  // delivery-order entry kinds
  typedef enum logic [1:0] {
    ITEM_PACKET   = 2'd0,
    ITEM_MARKER   = 2'd1,
    ITEM_RESERVED = 2'd2,
    ITEM_QUIESCE  = 2'd3
  } item_kind_e;

  // per-port drop and event counters, index within a port's block
  typedef enum logic [3:0] {
    PORT_CNT_FRAMES = 4'd0,
    PORT_CNT_FCS = 4'd1,
    PORT_CNT_IP_CHECKSUM = 4'd2,
    PORT_CNT_UDP_CHECKSUM = 4'd3,
    PORT_CNT_NOT_UDP = 4'd4,
    PORT_CNT_FRAGMENT = 4'd5,
    PORT_CNT_LENGTH = 4'd6,
    PORT_CNT_OVERFLOW = 4'd7,
    PORT_CNT_INIT_DISCARD = 4'd8,
    PORT_CNT_LOOKUP_MISS = 4'd9,
    PORT_CNT_DISABLED = 4'd10,
    PORT_CNT_MALFORMED = 4'd11,
    PORT_CNT_DELIVERED = 4'd12,
    PORT_CNT_HELD = 4'd13,
    PORT_CNT_DROPPED = 4'd14,
    PORT_CNT_RESERVED = 4'd15
  } port_counter_e;
  localparam int NUM_PORT_COUNTERS = 16;

  // per-channel 64-bit counters, index within a channel's row
  typedef enum logic [2:0] {
    CH_CNT_PACKETS_A = 3'd0,
    CH_CNT_PACKETS_B = 3'd1,
    CH_CNT_PACKETS_RETRANS = 3'd2,
    CH_CNT_PACKETS_SNAPSHOT = 3'd3,
    CH_CNT_DUPLICATES = 3'd4,
    CH_CNT_GAPS = 3'd5,
    CH_CNT_RECOVERED = 3'd6,
    CH_CNT_LOST = 3'd7
  } channel_counter_e;
  localparam int NUM_CHANNEL_COUNTERS = 8;

  // channel pipeline events other than packets
  typedef enum logic [2:0] {
    EVENT_NONE = 3'd0,
    EVENT_STATUS_READ = 3'd1,
    EVENT_QUIESCE = 3'd2,
    EVENT_CHANNEL_RESET = 3'd3,
    EVENT_TIMER = 3'd4,
    EVENT_REQUEST_DONE = 3'd5,
    EVENT_RESERVED_6 = 3'd6,
    EVENT_RESERVED_7 = 3'd7
  } event_kind_e;

  // lookup engine commands
  typedef enum logic [1:0] {
    LKP_OP_NONE   = 2'd0,
    LKP_OP_INSERT = 2'd1,
    LKP_OP_DELETE = 2'd2,
    LKP_OP_SEARCH = 2'd3
  } lkp_op_e;

  typedef enum logic [1:0] {
    LKP_STATUS_OK = 2'd0,
    LKP_STATUS_FULL = 2'd1,
    LKP_STATUS_EXISTS = 2'd2,
    LKP_STATUS_NOT_FOUND = 2'd3
  } lkp_status_e;

  // configuration tables, laid out exactly as their 32-bit registers

  // channel table entry, eight words, word 0 in the low bits
  typedef struct packed {
    logic [31:0]          first_seq;         // word 7
    logic [31:0]          max_gap;           // word 6
    logic [7:0]           reserved_5;        // word 5
    logic [23:0]          gap_bound_us;
    logic [31:0]          staleness_ns;      // word 4
    logic [7:0]           reserved_3;        // word 3
    logic [23:0]          line_wait_us;
    logic [15:0]          reply_port;        // word 2
    logic [1:0]           reserved_2;
    logic [13:0]          quota_cells;
    logic [9:0]           reserved_1b;       // word 1
    logic [DESC_W-1:0]    snapshot_desc;
    logic [1:0]           reserved_1a;
    logic [DESC_W-1:0]    reply_desc;
    logic [1:0]           reserved_1;
    logic [DESC_W-1:0]    live_desc;
    logic [11:0]          reserved_0b;       // word 0
    logic [SESSION_W-1:0] recovery_session;
    logic [RING_W-1:0]    ring;
    logic                 dest_ring;
    logic                 dest_stream;
    logic [CLASS_W-1:0]   class_id;
    logic                 reserved_0a;
    logic                 join_on_first;
    logic                 halt_on_session;
    recovery_mode_e       recovery_mode;
    arb_mode_e            arb_mode;
    logic                 enable;
  } chan_cfg_t;
  localparam int CHAN_CFG_WORDS = 8;

  // field bits of a channel entry, the reserved bits read zero
  function automatic chan_cfg_t chan_cfg_fields();
    chan_cfg_t fields;
    fields = '1;
    fields.reserved_5 = '0;
    fields.reserved_3 = '0;
    fields.reserved_2 = '0;
    fields.reserved_1b = '0;
    fields.reserved_1a = '0;
    fields.reserved_1 = '0;
    fields.reserved_0b = '0;
    fields.reserved_0a = '0;
    return fields;
  endfunction
  localparam chan_cfg_t CHAN_CFG_FIELDS = chan_cfg_fields();

  // framing descriptor entry, eight words, word 0 in the low bits
  typedef struct packed {
    logic [31:0]         reserved_7;           // word 7
    logic [31:0]         reserved_6;           // word 6
    logic [31:0]         reserved_5;           // word 5
    logic [7:0]          end_mask;             // word 4
    logic [7:0]          begin_mask;
    logic [1:0]          reserved_4b;
    logic [OFFSET_W-1:0] flag_offset;
    logic [1:0]          reserved_4a;
    logic [OFFSET_W-1:0] last_applied_offset;
    logic [7:0]          len_adder;            // word 3
    logic [4:0]          reserved_3b;
    logic                len_big_endian;
    field_width_e        len_width;
    logic [7:0]          len_offset;
    logic [7:0]          first_msg_offset;
    logic [18:0]         reserved_2b;          // word 2
    logic [4:0]          session_len;
    logic [1:0]          reserved_2a;
    logic [OFFSET_W-1:0] session_offset;
    logic [7:0]          hb_mask;              // word 1
    logic [7:0]          hb_value;
    logic [1:0]          reserved_1;
    logic [OFFSET_W-1:0] hb_offset;
    logic [5:0]          reserved_1a;
    logic                hb_count_zero;
    logic                hb_match;
    logic [4:0]          reserved_0b;          // word 0
    logic                count_big_endian;
    field_width_e        count_width;
    logic [1:0]          reserved_0a;
    logic [OFFSET_W-1:0] count_offset;
    logic [4:0]          reserved_0;
    logic                per_message;
    logic                seq_big_endian;
    logic                seq_64;
    logic [1:0]          reserved_00;
    logic [OFFSET_W-1:0] seq_offset;
  } desc_cfg_t;
  localparam int DESC_CFG_WORDS = 8;

  // field bits of a descriptor, words 5 to 7 hold none
  function automatic desc_cfg_t desc_cfg_fields();
    desc_cfg_t fields;
    fields = '1;
    fields.reserved_7 = '0;
    fields.reserved_6 = '0;
    fields.reserved_5 = '0;
    fields.reserved_4b = '0;
    fields.reserved_4a = '0;
    fields.reserved_3b = '0;
    fields.reserved_2b = '0;
    fields.reserved_2a = '0;
    fields.reserved_1 = '0;
    fields.reserved_1a = '0;
    fields.reserved_0b = '0;
    fields.reserved_0a = '0;
    fields.reserved_0 = '0;
    fields.reserved_00 = '0;
    return fields;
  endfunction
  localparam desc_cfg_t DESC_CFG_FIELDS = desc_cfg_fields();

  // message walk description handed to dfh_out
  typedef struct packed {
    logic per_message;
    logic [7:0] first_msg_offset;
    logic [7:0] len_offset;
    field_width_e len_width;
    logic len_big_endian;
    logic [7:0] len_adder;
  } framing_t;

  // ingress path

  // dfh_rx to the port arbiter, one per accepted frame
  typedef struct packed {
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [15:0] dst_port;
    logic [LEN_W-1:0] payload_len;
    logic [TIME_W-1:0] timestamp;
    logic [TAG_W-1:0] tag;
    logic [WINDOW_W-1:0] window;
  } pkt_summary_t;

  // lookup key and result
  typedef struct packed {
    logic [31:0] src_ip;
    logic [31:0] dst_ip;
    logic [15:0] dst_port;
    logic [PORT_W-1:0] port;
  } lkp_key_t;
  localparam int LKP_KEY_W = $bits(lkp_key_t);

  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    line_e line;
  } lkp_value_t;

  // dfh_lkp to dfh_hdr
  typedef struct packed {
    logic hit;
    logic [PORT_W-1:0] port;
    lkp_value_t value;
    pkt_summary_t summary;
  } lkp_result_t;

  // csr to lookup engine
  typedef struct packed {
    lkp_op_e op;
    lkp_key_t key;
    lkp_value_t value;
  } lkp_cmd_t;

  // engine reply, one per command
  typedef struct packed {
    lkp_status_e status;
    lkp_value_t  value;
  } lkp_reply_t;

  // non-packet event entering the channel pipeline
  typedef struct packed {
    event_kind_e kind;
    logic [CHANNEL_W-1:0] channel;
    logic [GAP_REC_W-1:0] gap_record;
    logic [31:0] arg;
  } seq_event_t;

  // dfh_hdr to dfh_seq, a packet (kind EVENT_NONE) or an event with its channel's configuration
  typedef struct packed {
    event_kind_e kind;
    logic [GAP_REC_W-1:0] gap_record;
    logic [31:0] event_arg;
    logic hit;
    logic malformed;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    logic [CHANNEL_W-1:0] channel;
    line_e line;
    logic [SEQ_W-1:0] seq;
    logic seq_64;
    logic [COUNT_W-1:0] count;
    logic heartbeat;
    logic [SESSION_ID_W-1:0] session_id;
    logic [SEQ_W-1:0] last_applied;
    logic snap_begin;
    logic snap_end;
    logic [TIME_W-1:0] timestamp;
    logic [LEN_W-1:0] payload_len;
    framing_t framing;
    chan_cfg_t cfg;
  } seq_pkt_t;

  // channel pipeline outputs

  // decision returned to the packet's port, in pipeline order
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    action_e action;
    drop_reason_e reason;
  } port_decision_t;

  // future record fields kept with a held packet, in its first cell
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    line_e line;
    logic [PORT_W-1:0] port;
    logic [7:0] flags;
    logic [SEQ_W-1:0] seq;
    logic [COUNT_W-1:0] head_skip;
    logic [COUNT_W-1:0] count;
    logic [TIME_W-1:0] timestamp;
    logic [LEN_W-1:0] payload_len;
    framing_t framing;
  } item_header_t;

  // delivery-order entry from the channel pipeline to dfh_out
  typedef struct packed {
    item_kind_e kind;
    logic [CHANNEL_W-1:0] channel;
    logic [CLASS_W-1:0] class_id;
    logic dest_stream;
    logic dest_ring;
    logic [RING_W-1:0] ring;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0] tag;
    line_e line;
    logic [7:0] flags;
    logic session_start;
    logic [SEQ_W-1:0] lost_before;
    logic [7:0] lost_flags;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] count;
    logic [COUNT_W-1:0] head_skip;
    logic [TIME_W-1:0] timestamp;
    logic [LEN_W-1:0] payload_len;
    framing_t framing;
  } dlv_entry_t;

  // A decision can take the reply messages of four held segments back out of RECOVERED, each
  // fewer than NUM_CELLS packets of fewer than 2^COUNT_W messages, so its change is signed.
  localparam int RECOVERED_CHANGE_W = CELL_W + COUNT_W + 3;

  // one row update of a channel's counters, whose lost count is added modulo 2^64 so that a
  // decision which discards held data can take it down
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic packet;
    line_e line;
    logic duplicate;
    logic gap;
    logic signed [RECOVERED_CHANGE_W-1:0] recovered;
    logic [SEQ_W-1:0] lost;
  } cnt_event_t;

  // sequences and messages taken out of a channel's counters when release trims them away
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0] lost;
    logic [COUNT_W-1:0] recovered;
  } cnt_fix_t;

  // channel status returned for a status read event
  typedef struct packed {
    logic [CHANNEL_W-1:0] channel;
    logic [SEQ_W-1:0] frontier;
    logic [SEQ_W-1:0] high_mark;
    logic [31:0] skew_ns;
    logic [31:0] last_a_ns;
    logic [31:0] last_b_ns;
    logic [2:0] open_gaps;
    logic session_valid;
    logic quiesced;
    logic halted;
    logic a_stale;
  } chan_status_t;

  // gap tracker, reorder buffer and recovery engine

  localparam int CELL_ROWS = 4;
  localparam int CELL_BYTES = CELL_ROWS * ROW_BYTES;
  localparam int CELLS_PER_BANK = NUM_CELLS / NUM_BANKS;
  localparam int BANK_ROWS = CELLS_PER_BANK * CELL_ROWS;
  localparam int BANK_W = 3;
  localparam int ITEM_HEADER_BYTES = 32;
  localparam int PACKET_CELLS_W = 6;
  localparam int CTRL_W = 6;

  // list elements: a held packet by its first cell, a gap record, a control element
  localparam int ELEM_W = 14;
  localparam logic [ELEM_W-1:0] ELEM_GAP_BASE = ELEM_W'(NUM_CELLS);
  localparam logic [ELEM_W-1:0] ELEM_CTRL_BASE = ELEM_W'(NUM_CELLS + NUM_GAP_RECORDS);
  localparam int NUM_ELEMS = NUM_CELLS + NUM_GAP_RECORDS + NUM_CTRL_ELEMS;

  // wrapping counts compared by equality or difference
  localparam int APPEND_W = 16;
  localparam int CELL_COUNT_W = 16;

  typedef enum logic [1:0] {
    ELEM_NONE = 2'd0,
    ELEM_HELD = 2'd1,
    ELEM_GAP  = 2'd2,
    ELEM_CTRL = 2'd3
  } elem_kind_e;

  // record carried by a gap marker or a control element
  typedef struct packed {
    item_kind_e        kind;
    logic              session_start;
    logic [7:0]        flags;
    line_e             line;
    logic [PORT_W-1:0] port;
    logic [TIME_W-1:0] timestamp;
    logic [SEQ_W-1:0]  seq;
    logic [SEQ_W-1:0]  count;
  } elem_record_t;

  // one list step of a decision, applied by dfh_gap in order
  typedef enum logic [2:0] {
    GOP_APPEND  = 3'd0,
    GOP_PREPEND = 3'd1,
    GOP_OPEN    = 3'd2,
    GOP_SPLIT   = 3'd3,
    GOP_CLOSE   = 3'd4,
    GOP_DISCARD = 3'd5,
    GOP_RSVD_6  = 3'd6,
    GOP_RSVD_7  = 3'd7
  } gap_op_e;

  typedef struct packed {
    gap_op_e              op;
    logic                 to_release;
    logic [GAP_REC_W-1:0] list_record;
    logic [GAP_REC_W-1:0] record;
    logic [GAP_REC_W-1:0] new_record;
    elem_kind_e           elem_kind;
    logic [ELEM_W-1:0]    elem;
    elem_record_t         content;
  } gap_uop_t;

  localparam int GAP_CMD_UOPS = 7;
  localparam int GAP_UOP_COUNT_W = 3;

  // everything one decision does to the channel's lists
  typedef struct packed {
    logic [CHANNEL_W-1:0]             channel;
    logic [CLASS_W-1:0]               class_id;
    logic                             dest_stream;
    logic                             dest_ring;
    logic [RING_W-1:0]                ring;
    logic [CELL_COUNT_W-1:0]          cells;
    logic [GAP_UOP_COUNT_W-1:0]       uop_count;
    gap_uop_t [GAP_CMD_UOPS-1:0]      uops;
  } gap_cmd_t;

  // a held packet's payload is expected from its port
  typedef struct packed {
    logic [PORT_W-1:0]         port;
    logic [TAG_W-1:0]          tag;
    logic [CELL_W-1:0]         first_cell;
    logic [PACKET_CELLS_W-1:0] cells;
    item_header_t              header;
  } hold_entry_t;

  // popped element on its way to dfh_out; a held packet's record fields come with its rows
  typedef struct packed {
    elem_kind_e           elem_kind;
    logic [CELL_W-1:0]    first_cell;
    logic [CHANNEL_W-1:0] channel;
    logic [CLASS_W-1:0]   class_id;
    logic                 dest_stream;
    logic                 dest_ring;
    logic [RING_W-1:0]    ring;
    elem_record_t         content;
  } rel_entry_t;

  // freed cells of one released or discarded packet
  typedef struct packed {
    logic [CHANNEL_W-1:0]      channel;
    logic [PACKET_CELLS_W-1:0] cells;
  } cell_free_t;

  // gap changes reported to the recovery engine
  typedef enum logic [1:0] {
    GUPD_OPEN   = 2'd0,
    GUPD_CHANGE = 2'd1,
    GUPD_SPLIT  = 2'd2,
    GUPD_CLOSE  = 2'd3
  } gap_update_e;

  typedef struct packed {
    gap_update_e             op;
    logic [CHANNEL_W-1:0]    channel;
    logic [GAP_REC_W-1:0]    record;
    logic [TAG_W-1:0]        tag;
    logic [GAP_REC_W-1:0]    parent;
    logic [SEQ_W-1:0]        start;
    logic [SEQ_W-1:0]        end_seq;
    logic [SESSION_ID_W-1:0] session_id;
    chan_cfg_t               cfg;
  } gap_update_t;

  localparam int GAP_UPDATES = 4;

  // why a timer event asks for a marker
  typedef enum logic [1:0] {
    EXPIRE_LINE_WAIT   = 2'd0,
    EXPIRE_RETRY_LIMIT = 2'd1,
    EXPIRE_BOUND       = 2'd2,
    EXPIRE_SNAPSHOT_WAIT = 2'd3
  } expire_reason_e;

  // output and dma

  // 32-byte output record, byte 0 in the low bits
  typedef struct packed {
    logic [SEQ_W-1:0] count;
    logic [TIME_W-1:0] timestamp;
    logic [SEQ_W-1:0] seq;
    logic [15:0] msg_len;
    logic [7:0] reserved;
    logic [7:0] line_port;
    logic [15:0] channel;
    logic [7:0] flags;
    record_type_e rec_type;
  } record_t;
  localparam int RECORD_BYTES = 32;

  // dfh_out to dfh_dma, one message per packet of beats
  typedef struct packed {
    logic [OUT_DATA_W-1:0] data;
    logic [OUT_KEEP_W-1:0] keep;
    logic last;
    logic [RING_W-1:0] ring;
  } dma_beat_t;

  // ring registers as seen by dfh_dma
  typedef struct packed {
    logic enable;
    logic [AXI_ADDR_W-1:0] base;
    logic [4:0] size_log2;
    logic [31:0] consumer;
    logic [AXI_ADDR_W-1:0] writeback;
    logic [15:0] irq_count;
    logic [23:0] irq_time_us;
  } ring_cfg_t;

  typedef struct packed {
    logic [31:0] producer;
    logic [31:0] dropped;
    logic stopped;
    logic irq;
  } ring_status_t;

  // register map, byte addresses

  localparam logic [CSR_ADDR_W-1:0] REG_ID = 20'h0_0000;
  localparam logic [CSR_ADDR_W-1:0] REG_VERSION = 20'h0_0004;
  localparam logic [CSR_ADDR_W-1:0] REG_CAPABILITY = 20'h0_0008;
  localparam logic [CSR_ADDR_W-1:0] REG_CONTROL = 20'h0_000C;
  localparam logic [CSR_ADDR_W-1:0] REG_STATUS = 20'h0_0010;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_STATUS = 20'h0_0014;
  localparam logic [CSR_ADDR_W-1:0] REG_IRQ_ENABLE = 20'h0_0018;
  localparam logic [CSR_ADDR_W-1:0] REG_CLASS_SHARE = 20'h0_001C;
  localparam logic [CSR_ADDR_W-1:0] REG_WATERMARK = 20'h0_0020;
  localparam logic [CSR_ADDR_W-1:0] REG_HALTED_CHANNEL = 20'h0_0024;
  localparam logic [CSR_ADDR_W-1:0] REG_GAP_STATUS = 20'h0_0028;
  localparam logic [CSR_ADDR_W-1:0] REG_LKP_KEY_SRC = 20'h0_0040;
  localparam logic [CSR_ADDR_W-1:0] REG_LKP_KEY_DST = 20'h0_0044;
  localparam logic [CSR_ADDR_W-1:0] REG_LKP_KEY_PORT = 20'h0_0048;
  localparam logic [CSR_ADDR_W-1:0] REG_LKP_VALUE = 20'h0_004C;
  localparam logic [CSR_ADDR_W-1:0] REG_LKP_COMMAND = 20'h0_0050;
  localparam logic [CSR_ADDR_W-1:0] REG_LKP_RESULT = 20'h0_0054;
  localparam logic [CSR_ADDR_W-1:0] REG_LKP_ENTRIES = 20'h0_0058;
  localparam logic [CSR_ADDR_W-1:0] REG_CH_COMMAND = 20'h0_0060;
  localparam logic [CSR_ADDR_W-1:0] REG_CH_COMMAND_STATUS = 20'h0_0064;
  localparam logic [CSR_ADDR_W-1:0] REG_PMU_CONTROL = 20'h0_0080;
  localparam logic [CSR_ADDR_W-1:0] REG_PMU_STATUS = 20'h0_0084;
  localparam logic [CSR_ADDR_W-1:0] REG_PMU_IDLE = 20'h0_0088;

  localparam logic [CSR_ADDR_W-1:0] BASE_PORT_COUNTERS = 20'h0_1000;
  localparam int PORT_COUNTER_STRIDE = 'h40;
  localparam logic [CSR_ADDR_W-1:0] BASE_RINGS = 20'h0_2000;
  localparam int RING_STRIDE = 'h40;
  localparam logic [CSR_ADDR_W-1:0] BASE_SESSIONS = 20'h0_3000;
  localparam int SESSION_STRIDE = 'h20;
  localparam logic [CSR_ADDR_W-1:0] BASE_TEMPLATES = 20'h0_4000;
  localparam int TEMPLATE_STRIDE = 'h40;
  localparam logic [CSR_ADDR_W-1:0] BASE_DESCRIPTORS = 20'h0_8000;
  localparam int DESCRIPTOR_STRIDE = 'h20;
  localparam logic [CSR_ADDR_W-1:0] BASE_CHANNELS = 20'h1_0000;
  localparam int CHANNEL_STRIDE = 'h20;
  localparam logic [CSR_ADDR_W-1:0] BASE_CHANNEL_STATUS = 20'h2_0000;
  localparam int CHANNEL_STATUS_STRIDE = 'h20;
  localparam logic [CSR_ADDR_W-1:0] BASE_COUNTERS = 20'h4_0000;
  localparam int COUNTER_STRIDE = 'h40;

  // ring register offsets within a ring's block
  localparam int RING_BASE_LO = 'h00;
  localparam int RING_BASE_HI = 'h04;
  localparam int RING_SIZE = 'h08;
  localparam int RING_CONTROL = 'h0C;
  localparam int RING_PRODUCER = 'h10;
  localparam int RING_CONSUMER = 'h14;
  localparam int RING_WRITEBACK_LO = 'h18;
  localparam int RING_WRITEBACK_HI = 'h1C;
  localparam int RING_IRQ_COUNT = 'h20;
  localparam int RING_IRQ_TIME = 'h24;
  localparam int RING_STATUS = 'h28;
  localparam int RING_DROPPED = 'h2C;

  localparam logic [31:0] BLOCK_ID = 32'h4446_4831;
  localparam logic [31:0] BLOCK_VERSION = 32'h0001_0000;

endpackage
