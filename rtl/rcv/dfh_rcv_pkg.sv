package dfh_rcv_pkg;

  import dfh_pkg::*;

  // time in microsecond ticks, compared by signed difference
  localparam int TICK_W = 32;
  localparam int SLOT_W = 8;
  localparam logic [TICK_W-1:0] MAX_DELAY_US = 'hFF_0000;

  localparam int ATTEMPT_W = 8;
  localparam int UPDATE_DEPTH = 128;
  // the stall rises with room for 24 more decisions of four updates, those past the issue point
  localparam int UPDATE_STALL_FREE = 96;
  localparam int EVENT_DEPTH = 8;
  // jobs of updates, held back at six so the two entries already read still fit
  localparam int KICK_DEPTH = 8;
  localparam int JOB_DEPTH = NUM_GAP_RECORDS;

  localparam int TEMPLATE_BYTES = 64;
  localparam int TEMPLATE_W = 8 * TEMPLATE_BYTES;
  localparam int TEMPLATE_WORDS = TEMPLATE_BYTES / 4;
  localparam int FRAME_LEN_W = 7;
  localparam int BEATS_W = 2;
  localparam int SESSION_WORDS = 8;

  // register window offsets from 0x03000
  localparam int REG_ADDR_W = 13;
  localparam logic [REG_ADDR_W-1:0] WINDOW_TEMPLATES = REG_ADDR_W'('h1000);
  localparam int SESSIONS_SPAN = NUM_SESSIONS * SESSION_STRIDE;
  localparam int TEMPLATES_SPAN = NUM_SESSIONS * TEMPLATE_STRIDE;

  // list of a wheel place, due list first
  typedef enum logic [1:0] {
    LIST_DUE = 2'd0,
    LIST_L0  = 2'd1,
    LIST_L1  = 2'd2,
    LIST_L2  = 2'd3
  } level_e;

  typedef enum logic [1:0] {
    PHASE_LINE_WAIT  = 2'd0,
    PHASE_RETRY      = 2'd1,
    PHASE_BOUND_WAIT = 2'd2,
    PHASE_DONE       = 2'd3
  } phase_e;

  // recovery session registers, word 0 in the low bits
  typedef struct packed {
    logic [31:0] reserved_7;         // word 7
    logic [31:0] reserved_6;         // word 6
    logic [7:0]  reserved_5;         // word 5
    logic [7:0]  bucket_depth;
    logic [15:0] token_interval_us;
    logic [23:0] first_backoff_us;   // word 4
    logic [7:0]  retry_limit;
    logic [31:0] max_count;          // word 3
    logic [18:0] reserved_2b;        // word 2
    logic [4:0]  id_len;
    logic [1:0]  reserved_2a;
    logic [5:0]  id_offset;
    logic [5:0]  reserved_1c;        // word 1
    logic        count_big_endian;
    logic        count_32;
    logic [1:0]  reserved_1b;
    logic [5:0]  count_offset;
    logic [5:0]  reserved_1a;
    logic        seq_big_endian;
    logic        seq_64;
    logic [1:0]  reserved_1;
    logic [5:0]  seq_offset;
    logic [1:0]  reserved_0c;        // word 0
    logic [5:0]  ip_offset;
    logic [4:0]  reserved_0b;
    logic [2:0]  egress_port;
    logic        reserved_0a;
    logic [6:0]  template_len;
    logic [4:0]  reserved_0;
    logic        insert_id;
    logic        snapshot_request;
    logic        enable;
  } session_cfg_t;

  // writable bits of each session word, the rest read zero
  localparam logic [SESSION_WORDS-1:0][31:0] SESSION_MASK = {
    32'h0000_0000,
    32'h0000_0000,
    32'h00FF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_1F3F,
    32'h033F_033F,
    32'h3F07_7F07
  };

  // gap update as kept by the engine, with its deadlines taken when it is queued
  typedef struct packed {
    gap_update_e             op;
    logic [CHANNEL_W-1:0]    channel;
    logic [GAP_REC_W-1:0]    record;
    logic [TAG_W-1:0]        tag;
    logic [GAP_REC_W-1:0]    parent;
    logic [SEQ_W-1:0]        start;
    logic [SEQ_W-1:0]        end_seq;
    logic [SESSION_ID_W-1:0] session_id;
    recovery_mode_e          mode;
    logic [SESSION_W-1:0]    session;
    logic [15:0]             reply_port;
    logic [TICK_W-1:0]       wait_at;
    logic [TICK_W-1:0]       bound_at;
  } upd_entry_t;

  // per-record fields that only the request builder reads, written when the record takes on a gap
  typedef struct packed {
    // the cursor until the builder first writes its own
    logic [SEQ_W-1:0]        cursor;
    logic [SESSION_ID_W-1:0] session_id;
    logic [15:0]             reply_port;
    recovery_mode_e          mode;
    logic [SESSION_W-1:0]    session;
  } rec_info_t;

  typedef struct packed {
    logic [SEQ_W-1:0] end_seq;
    logic [SEQ_W-1:0] start;
  } rec_bounds_t;

  // timer fields of a record, read by the update stages for a split's parent
  typedef struct packed {
    phase_e               phase;
    logic [ATTEMPT_W-1:0] attempts;
    logic [TICK_W-1:0]    bound;
    logic [TICK_W-1:0]    deadline;
  } rec_timer_t;

  // the whole record row, read by the walker
  typedef struct packed {
    logic [TAG_W-1:0]     tag;
    logic [CHANNEL_W-1:0] channel;
    recovery_mode_e       mode;
    logic [SESSION_W-1:0] session;
    rec_timer_t           timer;
  } rec_row_t;

  // builder requests to the record flags
  typedef struct packed {
    logic                 valid;
    logic [GAP_REC_W-1:0] record;
    logic                 clear_pending;
    logic                 clear_want;
    logic                 clear_restart;
  } job_ack_t;

  // signed distance b - a between two ticks
  function automatic logic signed [TICK_W-1:0] tick_diff(input logic [TICK_W-1:0] b,
                                                         input logic [TICK_W-1:0] a);
    return signed'(b - a);
  endfunction

endpackage
