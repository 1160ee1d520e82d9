package dfh_out_pkg;

  import dfh_pkg::*;

  // class queues
  localparam int QUEUE_DEPTH = 64;
  localparam int DLV_SKID = 32;

  // release staging per class, and rows of released packets ahead of the window. Only markers
  // and control elements carry a record, so records have a shallower table of their own.
  localparam int STAGE_DEPTH = 16;
  localparam int STAGE_RECORDS = 8;
  localparam int STAGE_ROOM = 2;
  localparam int RELROW_SLOTS = 2;

  // Per-channel counts of work inside the unit. They run through maximal-length feedback
  // sequences (x^7 + x^6 + 1 and x^5 + x^3 + 1) instead of binary, because a step then only
  // moves bits and 512 channels need no adders. A count is only ever compared with zero.
  localparam int DIRECT_COUNT_W = 7;
  localparam int POPPED_COUNT_W = 5;

  function automatic logic [DIRECT_COUNT_W-1:0] direct_step_up(logic [DIRECT_COUNT_W-1:0] count);
    return {count[5:0], count[6] ^ count[5]};
  endfunction

  function automatic logic [DIRECT_COUNT_W-1:0] direct_step_down(logic [DIRECT_COUNT_W-1:0] count);
    return {count[0] ^ count[6], count[6:1]};
  endfunction

  function automatic logic [POPPED_COUNT_W-1:0] popped_step_up(logic [POPPED_COUNT_W-1:0] count);
    return {count[3:0], count[4] ^ count[2]};
  endfunction

  function automatic logic [POPPED_COUNT_W-1:0] popped_step_down(logic [POPPED_COUNT_W-1:0] count);
    return {count[0] ^ count[3], count[4:1]};
  endfunction

  // zero, one, and the largest count, which a further step would wrap to zero
  localparam logic [DIRECT_COUNT_W-1:0] DIRECT_ZERO = DIRECT_COUNT_W'(1);
  localparam logic [DIRECT_COUNT_W-1:0] DIRECT_ONE = direct_step_up(DIRECT_ZERO);
  localparam logic [DIRECT_COUNT_W-1:0] DIRECT_LAST = direct_step_down(DIRECT_ZERO);
  localparam logic [POPPED_COUNT_W-1:0] POPPED_ZERO = POPPED_COUNT_W'(1);
  localparam logic [POPPED_COUNT_W-1:0] POPPED_ONE = popped_step_up(POPPED_ZERO);
  localparam logic [POPPED_COUNT_W-1:0] POPPED_LAST = popped_step_down(POPPED_ZERO);

  // row window between the port reader and the walk
  localparam int WINDOW_ROWS = 8;
  localparam int WINDOW_SLOT_W = $clog2(WINDOW_ROWS);
  localparam int WINDOW_BYTES_TOTAL = WINDOW_ROWS * ROW_BYTES;
  localparam int WINDOW_ADDR_W = $clog2(WINDOW_BYTES_TOTAL);
  localparam int ROW_INDEX_W = 16;
  localparam int BYTE_INDEX_W = ROW_INDEX_W + 6;
  localparam int PACKET_ROWS_W = 8;

  // beat shifter, coarse step in granules then fine step in bytes
  localparam int GRANULE_BYTES = 8;
  localparam int GRANULE_W = 8 * GRANULE_BYTES;
  localparam int WINDOW_GRANULES = WINDOW_BYTES_TOTAL / GRANULE_BYTES;
  localparam int GRANULE_INDEX_W = $clog2(WINDOW_GRANULES);
  localparam int BEAT_GRANULES = ROW_BYTES / GRANULE_BYTES + 1;

  // fifos between the stages
  localparam int ENTRY_FIFO_DEPTH = 4;
  localparam int READ_FIFO_DEPTH = 4;
  localparam int CMD_FIFO_DEPTH = 4;
  localparam int BEAT_FIFO_DEPTH = 4;

  // message walk widths
  localparam int WALK_LEN_W = 17;
  localparam int WALK_COUNT_W = 17;
  localparam int REL_OFFSET_W = 15;
  localparam int MIN_LEN_W = 9;

  // quiesce trackers, each counting the older entries still queued in every class
  localparam int QUIESCE_TRACKERS = 4;
  localparam int TRACKER_W = $clog2(QUIESCE_TRACKERS);
  localparam int HELD_W = $clog2(QUEUE_DEPTH + 8);

  typedef struct packed {
    logic tracked;
    logic [TRACKER_W-1:0] index;
  } quiesce_mark_t;

  // a class queue entry remembers whether popped elements of its channel were counted on arrival
  typedef struct packed {
    logic after_pop;
    dlv_entry_t entry;
  } live_entry_t;

  // entry as the walk takes it
  typedef struct packed {
    logic from_release;
    dlv_entry_t entry;
  } walk_entry_t;

  // share accounting
  localparam int SHARE_WINDOW_W = 8;

  typedef enum logic [1:0] {
    CMD_RECORD  = 2'd0,
    CMD_MESSAGE = 2'd1,
    CMD_FREE    = 2'd2,
    CMD_QUIESCE = 2'd3
  } cmd_kind_e;

  // one record, a message or a bookkeeping step, from the walk to the beat builder
  // the record sequence is base + seq_index, or base - seq_back ahead of a packet
  typedef struct packed {
    cmd_kind_e kind;
    record_t record;
    logic [WALK_COUNT_W-1:0] seq_index;
    logic seq_subtract;
    logic [SEQ_W-1:0] seq_back;
    logic entry_end;
    logic from_release;
    logic [BYTE_INDEX_W-1:0] start;
    logic free_valid;
    logic [ROW_INDEX_W-1:0] free_row;
    logic dest_stream;
    logic dest_ring;
    logic [RING_W-1:0] ring;
    logic [CLASS_W-1:0] class_id;
  } out_cmd_t;

  // port read request, one per selected packet
  typedef struct packed {
    logic              from_release;
    logic [PORT_W-1:0] port;
    logic [TAG_W-1:0]  tag;
    logic [LEN_W-1:0]  payload_len;
  } read_req_t;

  // finished beat on its way to the outputs
  typedef struct packed {
    logic quiesce;
    logic entry_end;
    logic from_release;
    logic [CHANNEL_W-1:0] channel;
    logic to_stream;
    logic to_ring;
    logic [CLASS_W-1:0] class_id;
    dma_beat_t beat;
  } out_beat_t;

endpackage
