package dfh_csr_pkg;

  import dfh_pkg::*;

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Counter corrections from dfh_out wait for a slot without a channel pipeline update. The room
  // falls while FIX_SLACK places are left, because dfh_out sees it two cycles late and a release
  // reaches the fifo six cycles after its selection, so eight can be on their way.
  localparam int FIX_DEPTH = 12;
  localparam int FIX_SLACK = 8;

  // address regions
  typedef enum logic [3:0] {
    REGION_UNMAPPED = 4'd0,
    REGION_GLOBAL = 4'd1,
    REGION_PORT_COUNTER = 4'd2,
    REGION_RING = 4'd3,
    REGION_RECOVERY = 4'd4,
    REGION_DESCRIPTOR = 4'd5,
    REGION_CHANNEL = 4'd6,
    REGION_CHANNEL_STATUS = 4'd7,
    REGION_COUNTER = 4'd8
  } region_e;

  typedef enum logic [4:0] {
    GLOBAL_ID = 5'd0,
    GLOBAL_VERSION = 5'd1,
    GLOBAL_CAPABILITY = 5'd2,
    GLOBAL_CONTROL = 5'd3,
    GLOBAL_STATUS = 5'd4,
    GLOBAL_IRQ_STATUS = 5'd5,
    GLOBAL_IRQ_ENABLE = 5'd6,
    GLOBAL_CLASS_SHARE = 5'd7,
    GLOBAL_WATERMARK = 5'd8,
    GLOBAL_HALTED_CHANNEL = 5'd9,
    GLOBAL_LKP_KEY_SRC = 5'd10,
    GLOBAL_LKP_KEY_DST = 5'd11,
    GLOBAL_LKP_KEY_PORT = 5'd12,
    GLOBAL_LKP_VALUE = 5'd13,
    GLOBAL_LKP_COMMAND = 5'd14,
    GLOBAL_LKP_RESULT = 5'd15,
    GLOBAL_LKP_ENTRIES = 5'd16,
    GLOBAL_CH_COMMAND = 5'd17,
    GLOBAL_CH_COMMAND_STATUS = 5'd18,
    GLOBAL_PMU_CONTROL = 5'd19,
    GLOBAL_PMU_STATUS = 5'd20,
    GLOBAL_PMU_IDLE = 5'd21,
    GLOBAL_GAP_STATUS = 5'd22,
    GLOBAL_NONE = 5'd31
  } global_reg_e;

  // words of a channel status block
  typedef enum logic [2:0] {
    STATUS_FRONTIER_LO  = 3'd0,
    STATUS_FRONTIER_HI  = 3'd1,
    STATUS_HIGH_MARK_LO = 3'd2,
    STATUS_HIGH_MARK_HI = 3'd3,
    STATUS_SKEW         = 3'd4,
    STATUS_LAST_A       = 3'd5,
    STATUS_LAST_B       = 3'd6,
    STATUS_FLAGS        = 3'd7
  } status_word_e;

  localparam int WORD_W = 4;
  localparam int INDEX_W = 9;

  // one decoded register access
  typedef struct packed {
    region_e            region;
    global_reg_e        global_reg;
    logic [INDEX_W-1:0] index;
    logic [WORD_W-1:0]  word;
    logic               read_only;
    logic               held;
  } access_t;

  // block sizes of the address map
  localparam int PORT_COUNTER_SPAN = NUM_PORTS * PORT_COUNTER_STRIDE;
  localparam int RING_SPAN = NUM_RINGS * RING_STRIDE;
  localparam int SESSION_SPAN = NUM_SESSIONS * SESSION_STRIDE;
  localparam int TEMPLATE_SPAN = NUM_SESSIONS * TEMPLATE_STRIDE;
  localparam int DESCRIPTOR_SPAN = NUM_DESCRIPTORS * DESCRIPTOR_STRIDE;
  localparam int CHANNEL_SPAN = NUM_CHANNELS * CHANNEL_STRIDE;
  localparam int CHANNEL_STATUS_SPAN = NUM_CHANNELS * CHANNEL_STATUS_STRIDE;
  localparam int COUNTER_SPAN = NUM_CHANNELS * COUNTER_STRIDE;

  // address bit of a block's index
  localparam int PORT_COUNTER_SHIFT = $clog2(PORT_COUNTER_STRIDE);
  localparam int RING_SHIFT = $clog2(RING_STRIDE);
  localparam int DESCRIPTOR_SHIFT = $clog2(DESCRIPTOR_STRIDE);
  localparam int CHANNEL_SHIFT = $clog2(CHANNEL_STRIDE);
  localparam int CHANNEL_STATUS_SHIFT = $clog2(CHANNEL_STATUS_STRIDE);
  localparam int COUNTER_SHIFT = $clog2(COUNTER_STRIDE);

  localparam int RING_WORDS = RING_DROPPED / 4 + 1;
  localparam int RING_STATUS_IRQ = 1;

  function automatic logic in_block(input logic [CSR_ADDR_W-1:0] addr,
                                    input logic [CSR_ADDR_W-1:0] base, input int span);
    return (32'(addr) >= 32'(base)) && (32'(addr) < 32'(base) + span);
  endfunction

  function automatic logic [INDEX_W-1:0] index_of(
      input logic [CSR_ADDR_W-1:0] addr, input logic [CSR_ADDR_W-1:0] base, input int shift);
    return INDEX_W'((addr - base) >> shift);
  endfunction

  function automatic logic [WORD_W-1:0] word_of(input logic [CSR_ADDR_W-1:0] addr, input int shift);
    return WORD_W'((addr & ((CSR_ADDR_W'(1) << shift) - 1'b1)) >> 2);
  endfunction

  function automatic global_reg_e global_of(input logic [CSR_ADDR_W-1:0] addr);
    case (addr)
      REG_ID:                return GLOBAL_ID;
      REG_VERSION:           return GLOBAL_VERSION;
      REG_CAPABILITY:        return GLOBAL_CAPABILITY;
      REG_CONTROL:           return GLOBAL_CONTROL;
      REG_STATUS:            return GLOBAL_STATUS;
      REG_IRQ_STATUS:        return GLOBAL_IRQ_STATUS;
      REG_IRQ_ENABLE:        return GLOBAL_IRQ_ENABLE;
      REG_CLASS_SHARE:       return GLOBAL_CLASS_SHARE;
      REG_WATERMARK:         return GLOBAL_WATERMARK;
      REG_HALTED_CHANNEL:    return GLOBAL_HALTED_CHANNEL;
      REG_LKP_KEY_SRC:       return GLOBAL_LKP_KEY_SRC;
      REG_LKP_KEY_DST:       return GLOBAL_LKP_KEY_DST;
      REG_LKP_KEY_PORT:      return GLOBAL_LKP_KEY_PORT;
      REG_LKP_VALUE:         return GLOBAL_LKP_VALUE;
      REG_LKP_COMMAND:       return GLOBAL_LKP_COMMAND;
      REG_LKP_RESULT:        return GLOBAL_LKP_RESULT;
      REG_LKP_ENTRIES:       return GLOBAL_LKP_ENTRIES;
      REG_CH_COMMAND:        return GLOBAL_CH_COMMAND;
      REG_CH_COMMAND_STATUS: return GLOBAL_CH_COMMAND_STATUS;
      REG_PMU_CONTROL:       return GLOBAL_PMU_CONTROL;
      REG_PMU_STATUS:        return GLOBAL_PMU_STATUS;
      REG_PMU_IDLE:          return GLOBAL_PMU_IDLE;
      REG_GAP_STATUS:        return GLOBAL_GAP_STATUS;
      default:               return GLOBAL_NONE;
    endcase
  endfunction

  function automatic logic global_read_only(input global_reg_e global_reg);
    case (global_reg)
      GLOBAL_ID, GLOBAL_VERSION, GLOBAL_CAPABILITY, GLOBAL_STATUS, GLOBAL_HALTED_CHANNEL,
      GLOBAL_LKP_RESULT, GLOBAL_LKP_ENTRIES, GLOBAL_CH_COMMAND_STATUS, GLOBAL_PMU_STATUS,
      GLOBAL_GAP_STATUS:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // the low two address bits are ignored
  function automatic access_t decode(input logic [CSR_ADDR_W-1:0] addr);
    access_t access;
    access = '{
        region: REGION_UNMAPPED,
        global_reg: GLOBAL_NONE,
        index: '0,
        word: '0,
        read_only: 1'b0,
        held: 1'b0
    };

    if (32'(addr) < 32'(BASE_PORT_COUNTERS)) begin
      access.global_reg = global_of({addr[CSR_ADDR_W-1:2], 2'b00});
      if (access.global_reg != GLOBAL_NONE) begin
        access.region = REGION_GLOBAL;
        access.read_only = global_read_only(access.global_reg);
      end
    end else if (in_block(addr, BASE_PORT_COUNTERS, PORT_COUNTER_SPAN)) begin
      access.region = REGION_PORT_COUNTER;
      access.index = index_of(addr, BASE_PORT_COUNTERS, PORT_COUNTER_SHIFT);
      access.word = word_of(addr, PORT_COUNTER_SHIFT);
      access.read_only = 1'b1;
    end else if (in_block(addr, BASE_RINGS, RING_SPAN)) begin
      access.index = index_of(addr, BASE_RINGS, RING_SHIFT);
      access.word  = word_of(addr, RING_SHIFT);
      if (32'(access.word) < RING_WORDS) begin
        access.region = REGION_RING;
      end
      access.read_only = (32'(access.word) == RING_PRODUCER / 4) || (32'(access.word) == RING_DROPPED / 4);
    end else if (in_block(
            addr, BASE_SESSIONS, SESSION_SPAN
        ) || in_block(
            addr, BASE_TEMPLATES, TEMPLATE_SPAN
        )) begin
      access.region = REGION_RECOVERY;
    end else if (in_block(addr, BASE_DESCRIPTORS, DESCRIPTOR_SPAN)) begin
      access.region = REGION_DESCRIPTOR;
      access.index  = index_of(addr, BASE_DESCRIPTORS, DESCRIPTOR_SHIFT);
      access.word   = word_of(addr, DESCRIPTOR_SHIFT);
      access.held   = 1'b1;
    end else if (in_block(addr, BASE_CHANNELS, CHANNEL_SPAN)) begin
      access.region = REGION_CHANNEL;
      access.index  = index_of(addr, BASE_CHANNELS, CHANNEL_SHIFT);
      access.word   = word_of(addr, CHANNEL_SHIFT);
      access.held   = 1'b1;
    end else if (in_block(addr, BASE_CHANNEL_STATUS, CHANNEL_STATUS_SPAN)) begin
      access.region = REGION_CHANNEL_STATUS;
      access.index = index_of(addr, BASE_CHANNEL_STATUS, CHANNEL_STATUS_SHIFT);
      access.word = word_of(addr, CHANNEL_STATUS_SHIFT);
      access.read_only = 1'b1;
      access.held = 1'b1;
    end else if (in_block(addr, BASE_COUNTERS, COUNTER_SPAN)) begin
      access.region = REGION_COUNTER;
      access.index = index_of(addr, BASE_COUNTERS, COUNTER_SHIFT);
      access.word = word_of(addr, COUNTER_SHIFT);
      access.read_only = 1'b1;
      access.held = 1'b1;
    end
    return access;
  endfunction

endpackage
