package dfh_buf_pkg;

  import dfh_pkg::*;

  // bank layout
  localparam int LANES = 2;
  localparam int LANE_W = ROW_W / LANES;
  localparam int CELL_IN_BANK_W = CELL_W - BANK_W;
  localparam int ROW_IN_CELL_W = $clog2(CELL_ROWS);
  localparam int BANK_ADDR_W = CELL_IN_BANK_W + ROW_IN_CELL_W;
  localparam int BANK_COUNT_W = CELL_IN_BANK_W + 1;
  localparam int FREE_COUNT_W = CELL_W + 1;

  // stored rows of the largest packet, ceil((32 + 9000) / 64)
  localparam int PACKET_ROWS_W = 8;

  // queues
  localparam int HOLD_QUEUE_DEPTH = 256;
  localparam int WRITE_SKID_DEPTH = 4;
  localparam int REL_FIFO_DEPTH = 8;
  localparam int REL_COUNT_W = $clog2(REL_FIFO_DEPTH + 1);

  // allocation keeps at least this many awake banks in rotation
  localparam int SPREAD_BANKS = 4;

  // a bank is woken below either figure
  localparam int WAKE_FREE_CELLS = 256;
  localparam int MIN_AWAKE_BANKS = 2;

  // held packet waiting for its rows on one port
  typedef struct packed {
    logic [TAG_W-1:0]         tag;
    logic [CELL_W-1:0]        first_cell;
    logic [PACKET_ROWS_W-1:0] in_rows;
    logic                     extra_row;
  } hold_slot_t;

  // one stored row on its way to a bank
  typedef struct packed {
    logic [BANK_W-1:0]      bank;
    logic [BANK_ADDR_W-1:0] addr;
    logic [LANES-1:0]       lanes;
    logic [ROW_W-1:0]       data;
    logic                   last;
    logic [CELL_W-1:0]      first_cell;
  } row_write_t;

  // what a dequeue needs to know before its first read
  typedef struct packed {
    logic [PACKET_ROWS_W-1:0] rows;
    logic                     tail;
    logic [CHANNEL_W-1:0]     channel;
  } packet_info_t;

  // one release row as it leaves
  typedef struct packed {
    logic [CELL_W-1:0] first_cell;
    item_header_t      header;
    logic [ROW_W-1:0]  data;
    logic              last;
  } rel_row_t;

  // a release row without its data
  typedef struct packed {
    logic [CELL_W-1:0] first_cell;
    item_header_t      header;
    logic              last;
  } rel_info_t;

  // stored rows, ceil((32 + len) / 64)
  function automatic logic [PACKET_ROWS_W-1:0] stored_rows(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] sum;
    sum = {1'b0, len} + (LEN_W + 1)'(ITEM_HEADER_BYTES + ROW_BYTES - 1);
    return PACKET_ROWS_W'(sum >> $clog2(ROW_BYTES));
  endfunction

  // input rows, ceil(len / 64)
  function automatic logic [PACKET_ROWS_W-1:0] input_rows(input logic [LEN_W-1:0] len);
    logic [LEN_W:0] sum;
    sum = {1'b0, len} + (LEN_W + 1)'(ROW_BYTES - 1);
    return PACKET_ROWS_W'(sum >> $clog2(ROW_BYTES));
  endfunction

  // payload reaches the upper half of the last stored row
  function automatic logic has_tail(input logic [5:0] len_low);
    return (len_low != 6'd0) && (len_low <= 6'(ITEM_HEADER_BYTES));
  endfunction

endpackage
