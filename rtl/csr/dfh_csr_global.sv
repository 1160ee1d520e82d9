module dfh_csr_global
  import dfh_pkg::*;
  import dfh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // free-running clock of the fewest-records watch
    input logic i_watch_clk,

    input  logic                         i_write,
    input  global_reg_e                  i_write_reg,
    input  logic        [CSR_DATA_W-1:0] i_write_data,
    output logic                         o_write_busy,

    input  global_reg_e                  i_read_reg,
    input  logic                         i_read_take,
    output logic        [CSR_DATA_W-1:0] o_read_data,

    input logic i_init_done,

    output logic              o_lkp_cmd_valid,
    input  logic              i_lkp_cmd_ready,
    output lkp_cmd_t          o_lkp_cmd,
    input  logic              i_lkp_reply_valid,
    input  lkp_reply_t        i_lkp_reply,
    input  logic       [11:0] i_lkp_entries,

    output logic                       o_ch_event_valid,
    output seq_event_t                 o_ch_event,
    input  logic                       i_ch_event_sent,
    input  logic                       i_quiesced_valid,
    input  logic       [CHANNEL_W-1:0] i_quiesced_channel,

    // no counter correction between dfh_out and the counter rows
    input logic i_fix_idle,

    input logic                 i_halt_valid,
    input logic [CHANNEL_W-1:0] i_halt_channel,
    input logic                 i_dma_error,

    output logic [NUM_CLASSES-1:0][7:0] o_class_share,
    output logic                        o_irq,

    // gap path
    output logic [   WATERMARK_W-1:0] o_watermark,
    input  logic [     GAP_REC_W:0]   i_free_records,

    // power manager
    output logic [PMU_CONTROL_W-1:0] o_pmu_control,
    output logic [   PMU_IDLE_W-1:0] o_pmu_idle,
    input  logic [   CSR_DATA_W-1:0] i_pmu_status,

    output logic o_busy
);

  // build options
  localparam int GAP_RECORDS_AVAILABLE = NUM_GAP_RECORDS;
  localparam bit BUFFER_PRESENT = 1'b1;
  localparam bit RECOVERY_PRESENT = 1'b1;
  localparam bit PMU_PRESENT = 1'b1;
  localparam logic [CSR_DATA_W-1:0] CAPABILITY = {
    8'(NUM_RINGS),
    8'(NUM_PORTS),
    4'b0,
    PMU_PRESENT,
    RECOVERY_PRESENT,
    BUFFER_PRESENT,
    9'(GAP_RECORDS_AVAILABLE)
  };

  localparam logic [PMU_IDLE_W-1:0] PMU_IDLE_RESET = PMU_IDLE_W'(256);
  localparam logic [CSR_DATA_W-1:0] CLASS_SHARE_RESET = 32'h0808_0808;
  localparam logic [WATERMARK_W-1:0] WATERMARK_RESET = WATERMARK_W'(7936);

  // interrupt status bits
  localparam int IRQ_BITS = 3;
  localparam int IRQ_DMA_ERROR = 0;
  localparam int IRQ_HALTED = 1;
  localparam int IRQ_LKP_DONE = 2;

  // channel command codes
  localparam logic [1:0] CH_OP_QUIESCE = 2'd1;
  localparam logic [1:0] CH_OP_RESET = 2'd2;

  typedef enum logic [1:0] {
    LKP_IDLE  = 2'd0,
    LKP_ISSUE = 2'd1,
    LKP_WAIT  = 2'd2
  } lkp_state_e;

  typedef enum logic [1:0] {
    CH_IDLE   = 2'd0,
    CH_SEND   = 2'd1,
    CH_DRAIN  = 2'd2,
    CH_SETTLE = 2'd3
  } ch_state_e;

  // register fields
  typedef struct packed {
    logic [PORT_W-1:0] port;
    logic [15:0]       dst_port;
  } key_port_t;

  typedef struct packed {
    logic [3:0]           reserved_27;
    line_e                line;
    logic                 reserved_25;
    logic [CHANNEL_W-1:0] channel;
    logic [6:0]           reserved_9;
    logic                 valid;
    logic [5:0]           reserved_2;
    lkp_status_e          status;
  } lkp_result_t;

  typedef struct packed {
    logic [13:0]          reserved_18;
    line_e                line;
    logic [6:0]           reserved_9;
    logic [CHANNEL_W-1:0] channel;
  } lkp_value_reg_t;

  typedef struct packed {
    logic [13:0]          reserved_18;
    logic [1:0]           command;
    logic [6:0]           reserved_9;
    logic [CHANNEL_W-1:0] channel;
  } ch_command_t;

  typedef struct packed {
    logic                 valid;
    logic [21:0]          reserved_9;
    logic [CHANNEL_W-1:0] channel;
  } halted_reg_t;

  logic           [   IRQ_BITS-1:0] irq_status_r;
  logic           [   IRQ_BITS-1:0] irq_status_nxt;
  logic           [   IRQ_BITS-1:0] irq_enable_r;
  logic           [ CSR_DATA_W-1:0] class_share_r;
  logic           [WATERMARK_W-1:0] watermark_r;
  logic           [PMU_CONTROL_W-1:0] pmu_control_r;
  logic           [ PMU_IDLE_W-1:0] pmu_idle_r;
  logic           [    GAP_REC_W:0] fewest_records_r;
  halted_reg_t                      halted_r;
  logic           [           31:0] key_src_r;
  logic           [           31:0] key_dst_r;
  key_port_t                        key_port_r;
  lkp_value_reg_t                   lkp_value_r;
  lkp_value_reg_t                   lkp_value_written;
  lkp_state_e                       lkp_state_r;
  lkp_cmd_t                         lkp_cmd_r;
  lkp_result_t                      lkp_result_r;
  ch_state_e                        ch_state_r;
  ch_command_t                      ch_command_r;
  logic                             ch_done_r;

  logic                             lkp_busy;
  logic                             ch_busy;
  logic                             write_accepted;
  logic                             lkp_start;
  logic                             ch_start;
  ch_command_t                      ch_written;
  logic           [ CSR_DATA_W-1:0] read_word;

  assign lkp_busy = (lkp_state_r != LKP_IDLE);
  assign ch_busy = (ch_state_r != CH_IDLE);

  assign o_write_busy = ((i_write_reg == GLOBAL_LKP_COMMAND) && lkp_busy) ||
                        ((i_write_reg == GLOBAL_CH_COMMAND) && ch_busy);
  assign write_accepted = i_write && !o_write_busy;

  // reserved fields read zero
  always_comb begin
    ch_written = ch_command_t'(i_write_data);
    ch_written.reserved_18 = '0;
    ch_written.reserved_9 = '0;
    lkp_value_written = lkp_value_reg_t'(i_write_data);
    lkp_value_written.reserved_18 = '0;
    lkp_value_written.reserved_9 = '0;
  end
  assign lkp_start = write_accepted && (i_write_reg == GLOBAL_LKP_COMMAND) &&
                     (lkp_op_e'(i_write_data[1:0]) != LKP_OP_NONE);
  assign ch_start = write_accepted && (i_write_reg == GLOBAL_CH_COMMAND) &&
                    ((ch_written.command == CH_OP_QUIESCE) || (ch_written.command == CH_OP_RESET));

  // plain registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_enable_r  <= '0;
      class_share_r <= CLASS_SHARE_RESET;
      watermark_r   <= WATERMARK_RESET;
      pmu_control_r <= '0;
      pmu_idle_r    <= PMU_IDLE_RESET;
      key_src_r     <= '0;
      key_dst_r     <= '0;
      key_port_r    <= '0;
      lkp_value_r   <= '0;
      ch_command_r  <= '0;
    end else if (write_accepted) begin
      case (i_write_reg)
        GLOBAL_IRQ_ENABLE:   irq_enable_r <= i_write_data[IRQ_BITS-1:0];
        GLOBAL_CLASS_SHARE:  class_share_r <= i_write_data;
        GLOBAL_WATERMARK:    watermark_r <= i_write_data[WATERMARK_W-1:0];
        GLOBAL_PMU_CONTROL:  pmu_control_r <= i_write_data[PMU_CONTROL_W-1:0];
        GLOBAL_PMU_IDLE:     pmu_idle_r <= i_write_data[PMU_IDLE_W-1:0];
        GLOBAL_LKP_KEY_SRC:  key_src_r <= i_write_data;
        GLOBAL_LKP_KEY_DST:  key_dst_r <= i_write_data;
        GLOBAL_LKP_KEY_PORT: key_port_r <= i_write_data[$bits(key_port_t)-1:0];
        GLOBAL_LKP_VALUE:    lkp_value_r <= lkp_value_written;
        GLOBAL_CH_COMMAND:   ch_command_r <= ch_written;
        default:             ;
      endcase
    end
  end

  // The fewest free gap records since the last read of the gap status. The count can dip for a
  // single cycle, so the watch runs on the free-running clock rather than keep the gate open.
  always_ff @(posedge i_watch_clk) begin
    if (!i_rst_n) begin
      fewest_records_r <= (GAP_REC_W + 1)'(NUM_GAP_RECORDS);
    end else if (i_read_take && (i_read_reg == GLOBAL_GAP_STATUS)) begin
      fewest_records_r <= i_free_records;
    end else if (i_free_records < fewest_records_r) begin
      fewest_records_r <= i_free_records;
    end
  end

  // a command in flight changes state without an access
  assign o_busy = lkp_busy || ch_busy;

  assign o_watermark   = watermark_r;
  assign o_pmu_control = pmu_control_r;
  assign o_pmu_idle    = pmu_idle_r;

  // interrupt status, a new event wins over a clear in the same cycle
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (write_accepted && (i_write_reg == GLOBAL_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_nxt & ~i_write_data[IRQ_BITS-1:0];
    end
    if (i_dma_error) begin
      irq_status_nxt[IRQ_DMA_ERROR] = 1'b1;
    end
    if (i_halt_valid) begin
      irq_status_nxt[IRQ_HALTED] = 1'b1;
    end
    if (i_lkp_reply_valid && lkp_busy) begin
      irq_status_nxt[IRQ_LKP_DONE] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      halted_r     <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      if (i_halt_valid) begin
        halted_r.valid   <= 1'b1;
        halted_r.channel <= i_halt_channel;
      end else if (write_accepted && (i_write_reg == GLOBAL_IRQ_STATUS) &&
                   i_write_data[IRQ_HALTED]) begin
        halted_r <= '0;
      end
    end
  end

  assign o_irq = |(irq_status_r & irq_enable_r);
  assign o_class_share = class_share_r;

  // lookup command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lkp_state_r  <= LKP_IDLE;
      lkp_result_r <= '0;
    end else begin
      case (lkp_state_r)
        LKP_IDLE: begin
          if (lkp_start) begin
            lkp_state_r  <= LKP_ISSUE;
            lkp_result_r <= '0;
          end
        end
        LKP_ISSUE: begin
          if (i_lkp_cmd_ready) begin
            lkp_state_r <= LKP_WAIT;
          end
        end
        default: ;
      endcase
      if (lkp_busy && i_lkp_reply_valid) begin
        lkp_state_r         <= LKP_IDLE;
        lkp_result_r.status <= i_lkp_reply.status;
        lkp_result_r.valid  <= 1'b1;
        if ((lkp_cmd_r.op == LKP_OP_SEARCH) && (i_lkp_reply.status == LKP_STATUS_OK)) begin
          lkp_result_r.channel <= i_lkp_reply.value.channel;
          lkp_result_r.line    <= i_lkp_reply.value.line;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lkp_start) begin
      lkp_cmd_r.op            <= lkp_op_e'(i_write_data[1:0]);
      lkp_cmd_r.key.src_ip    <= key_src_r;
      lkp_cmd_r.key.dst_ip    <= key_dst_r;
      lkp_cmd_r.key.dst_port  <= key_port_r.dst_port;
      lkp_cmd_r.key.port      <= key_port_r.port;
      lkp_cmd_r.value.channel <= lkp_value_r.channel;
      lkp_cmd_r.value.line    <= lkp_value_r.line;
    end
  end

  assign o_lkp_cmd_valid = (lkp_state_r == LKP_ISSUE);
  assign o_lkp_cmd = lkp_cmd_r;

  // channel command
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ch_state_r <= CH_IDLE;
      ch_done_r  <= 1'b0;
    end else begin
      case (ch_state_r)
        CH_IDLE: begin
          if (ch_start) begin
            ch_state_r <= CH_SEND;
            ch_done_r  <= 1'b0;
          end
        end
        CH_SEND: begin
          if (i_ch_event_sent) begin
            if (ch_command_r.command == CH_OP_QUIESCE) begin
              ch_state_r <= CH_DRAIN;
            end else begin
              ch_state_r <= CH_IDLE;
              ch_done_r  <= 1'b1;
            end
          end
        end
        CH_DRAIN: begin
          if (i_quiesced_valid && (i_quiesced_channel == ch_command_r.channel)) begin
            ch_state_r <= CH_SETTLE;
          end
        end
        // The idle flag lags dfh_out by a cycle, so it is first looked at in the cycle after the
        // report, when every correction selected before the quiesce shows in it.
        CH_SETTLE: begin
          if (i_fix_idle) begin
            ch_state_r <= CH_IDLE;
            ch_done_r  <= 1'b1;
          end
        end
        default: ch_state_r <= CH_IDLE;
      endcase
    end
  end

  assign o_ch_event_valid = (ch_state_r == CH_SEND);
  always_comb begin
    o_ch_event = '0;
    o_ch_event.kind = (ch_command_r.command == CH_OP_QUIESCE) ? EVENT_QUIESCE : EVENT_CHANNEL_RESET;
    o_ch_event.channel = ch_command_r.channel;
  end

  // register reads, registered
  always_comb begin
    read_word = '0;
    case (i_read_reg)
      GLOBAL_ID:                read_word = BLOCK_ID;
      GLOBAL_VERSION:           read_word = BLOCK_VERSION;
      GLOBAL_CAPABILITY:        read_word = CAPABILITY;
      GLOBAL_STATUS:            read_word = CSR_DATA_W'({ch_busy, lkp_busy, i_init_done});
      GLOBAL_IRQ_STATUS:        read_word = CSR_DATA_W'(irq_status_r);
      GLOBAL_IRQ_ENABLE:        read_word = CSR_DATA_W'(irq_enable_r);
      GLOBAL_CLASS_SHARE:       read_word = class_share_r;
      GLOBAL_WATERMARK:         read_word = CSR_DATA_W'(watermark_r);
      GLOBAL_HALTED_CHANNEL:    read_word = halted_r;
      GLOBAL_LKP_KEY_SRC:       read_word = key_src_r;
      GLOBAL_LKP_KEY_DST:       read_word = key_dst_r;
      GLOBAL_LKP_KEY_PORT:      read_word = CSR_DATA_W'(key_port_r);
      GLOBAL_LKP_VALUE:         read_word = lkp_value_r;
      GLOBAL_LKP_COMMAND:       read_word = CSR_DATA_W'(lkp_busy);
      GLOBAL_LKP_RESULT:        read_word = lkp_result_r;
      GLOBAL_LKP_ENTRIES:       read_word = CSR_DATA_W'(i_lkp_entries);
      GLOBAL_CH_COMMAND:        read_word = CSR_DATA_W'(ch_command_r);
      GLOBAL_CH_COMMAND_STATUS: read_word = CSR_DATA_W'({ch_done_r, ch_busy});
      GLOBAL_PMU_CONTROL:       read_word = CSR_DATA_W'(pmu_control_r);
      GLOBAL_PMU_STATUS:        read_word = i_pmu_status;
      GLOBAL_PMU_IDLE:          read_word = CSR_DATA_W'(pmu_idle_r);
      GLOBAL_GAP_STATUS:
      read_word = {7'd0, fewest_records_r, 7'd0, i_free_records};
      default:                  read_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_read_data <= read_word;
  end

`ifndef SYNTHESIS
  property p_lkp_cmd_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_lkp_cmd_valid && !i_lkp_cmd_ready) |=>
        o_lkp_cmd_valid && $stable(
        o_lkp_cmd
    );
  endproperty
  a_lkp_cmd_stable :
  assert property (p_lkp_cmd_stable);

  property p_ch_event_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_ch_event_valid && !i_ch_event_sent) |=>
        o_ch_event_valid && $stable(
        o_ch_event
    );
  endproperty
  a_ch_event_stable :
  assert property (p_ch_event_stable);

  property p_no_start_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n) !(lkp_busy && lkp_start) && !(ch_busy && ch_start);
  endproperty
  a_no_start_while_busy :
  assert property (p_no_start_while_busy);
`endif

endmodule
