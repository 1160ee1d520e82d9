package dfh_dma_pkg;

  import dfh_pkg::*;

  // staging, two banks of 64 rows of one slot each
  localparam int STAGE_ROWS = 128;
  localparam int STAGE_BANK_ROWS = STAGE_ROWS / 2;
  localparam int STAGE_BANK_ADDR_W = $clog2(STAGE_BANK_ROWS);
  localparam int STAGE_PTR_W = $clog2(STAGE_ROWS) + 1;

  localparam int SLOT_BYTES = 64;
  localparam int SLOT_SHIFT = 6;
  localparam int PAGE_SLOTS = 64;
  localparam int NEED_W = 11;
  localparam int THRESHOLD_W = 13;
  localparam int GEN_W = 2;
  localparam int BEAT_W = 6;
  localparam int ITEMS_W = 7;
  localparam int IRQ_COUNT_W = 17;

  // one staged row
  typedef struct packed {
    logic [RING_W-1:0] ring;
    logic [GEN_W-1:0]  gen;
    logic [31:0]       slot;
    logic              record_end;
  } row_meta_t;

  // one burst ready for the write address channel
  typedef struct packed {
    logic [RING_W-1:0]  ring;
    logic [GEN_W-1:0]   gen;
    logic [31:0]        slot;
    logic [BEAT_W-1:0]  last_beat;
    logic               producer_valid;
    logic [31:0]        producer;
    logic [ITEMS_W-1:0] records;
  } burst_t;

  typedef enum logic [1:0] {
    W_DATA      = 2'd0,
    W_WRITEBACK = 2'd1,
    W_DISCARD   = 2'd2
  } w_kind_e;

  // write data work, in address order
  typedef struct packed {
    w_kind_e           kind;
    logic [BEAT_W-1:0] last_beat;
    logic [31:0]       value;
    logic [3:0]        lane;
  } w_cmd_t;

  // burst waiting for its response
  typedef struct packed {
    logic               writeback;
    logic [RING_W-1:0]  ring;
    logic [GEN_W-1:0]   gen;
    logic               producer_valid;
    logic [31:0]        producer;
    logic [ITEMS_W-1:0] records;
  } pending_t;

  // Records a channel still owes its ring, RAM part, written in this order: the range dropped,
  // a dropped session start, and the range dropped after that start. Ends are one past the last
  // dropped sequence. The part flags mean something only while the entry is valid.
  typedef struct packed {
    logic [SEQ_W-1:0]  next_end;
    logic [SEQ_W-1:0]  next_first;
    logic              has_next;
    logic [SEQ_W-1:0]  start;
    logic              has_start;
    logic [SEQ_W-1:0]  last_end;
    logic [SEQ_W-1:0]  first;
    logic              has_range;
    logic [RING_W-1:0] ring;
  } range_t;

  // input beat as the decision stage takes it, the range end added in two halves
  typedef struct packed {
    logic                  first;
    logic                  last;
    logic [RING_W-1:0]     ring;
    logic [OUT_DATA_W-1:0] data;
    logic [NEED_W-1:0]     need;
    logic [SEQ_W/2-1:0]    end_low;
    logic                  end_carry;
    logic [SEQ_W/2-1:0]    seq_high;
    logic [SEQ_W/2-1:0]    span_high;
  } admit_beat_t;

  // dropped range with its flag bits
  typedef struct packed {
    logic   queued;
    logic   valid;
    range_t range;
  } range_entry_t;

  // 32-bit sum with carry out. The upper half is chosen by the carry of the lower half, because
  // a 32-bit ripple behind an input delay does not fit in the cycle.
  function automatic logic [32:0] select_add(input logic [31:0] a, input logic [31:0] b);
    logic [16:0] low;
    logic [16:0] high;
    logic [16:0] high_carry;
    low = {1'b0, a[15:0]} + {1'b0, b[15:0]};
    high = {1'b0, a[31:16]} + {1'b0, b[31:16]};
    high_carry = {1'b0, a[31:16]} + {1'b0, b[31:16]} + 17'd1;
    return low[16] ? {high_carry, low[15:0]} : {high, low[15:0]};
  endfunction

endpackage
