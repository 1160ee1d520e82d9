package dfh_gap_pkg;

  import dfh_pkg::*;

  // one release queue per channel, then the discard queue
  localparam int NUM_QUEUES = NUM_CHANNELS + 1;
  localparam int QUEUE_W = CHANNEL_W + 1;
  localparam logic [QUEUE_W-1:0] DISCARD_QUEUE = QUEUE_W'(NUM_CHANNELS);

  // Links live in nodes of their own, so a popped cell or element can be reused at once.
  // Element nodes come from a counter at first, and each queue starts on a fixed anchor.
  localparam int NUM_NODES = NUM_ELEMS + NUM_QUEUES;
  localparam int NODE_W = 14;
  localparam logic [NODE_W-1:0] ANCHOR_BASE = NODE_W'(NUM_ELEMS);
  localparam int SEG_COUNT_W = ELEM_W + 1;

  // o_stall rises with 24 slots free, enough for the 20 or so commands still in flight
  localparam int CMD_DEPTH = 32;
  localparam int CMD_STALL_FREE = 24;

  localparam int DEQ_DEPTH = 4;

  // a link names the next node and the element stored there
  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [ELEM_W-1:0] elem;
  } gap_link_t;

  // held segment behind a gap record
  typedef struct packed {
    gap_link_t              head;
    logic [NODE_W-1:0]      tail;
    logic [SEG_COUNT_W-1:0] count;
  } gap_seg_t;

  // a queue's head as the release engine keeps it: the node to free when it leaves, its link,
  // and the pops before it
  typedef struct packed {
    logic [NODE_W-1:0]   anchor;
    gap_link_t           link;
    logic [APPEND_W-1:0] pops;
  } gap_head_t;

  // delivery-side fields of a channel, written with every command
  typedef struct packed {
    logic              dest_stream;
    logic              dest_ring;
    logic [RING_W-1:0] ring;
  } gap_dest_t;

  function automatic elem_kind_e elem_kind_of(logic [ELEM_W-1:0] elem);
    if (elem < ELEM_GAP_BASE) return ELEM_HELD;
    if (elem < ELEM_CTRL_BASE) return ELEM_GAP;
    return ELEM_CTRL;
  endfunction

  // channel group of a queue, none for the discard queue
  function automatic logic [NUM_GROUPS-1:0] group_hit(logic valid, logic [QUEUE_W-1:0] queue);
    logic [NUM_GROUPS-1:0] hit;
    hit = '0;
    if (valid && !queue[QUEUE_W-1]) hit[queue[CHANNEL_W-1-:GROUP_W]] = 1'b1;
    return hit;
  endfunction

endpackage
