module dfh_csr_rings
  import dfh_pkg::*;
  import dfh_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_write,
    input logic [    RING_W-1:0] i_write_ring,
    input logic [    WORD_W-1:0] i_write_word,
    input logic [CSR_DATA_W-1:0] i_write_data,

    input  logic [    RING_W-1:0] i_read_ring,
    input  logic [    WORD_W-1:0] i_read_word,
    output logic [CSR_DATA_W-1:0] o_read_data,

    output ring_cfg_t    [NUM_RINGS-1:0] o_ring_cfg,
    output logic         [NUM_RINGS-1:0] o_ring_irq_ack,
    input  ring_status_t [NUM_RINGS-1:0] i_ring_status,

    output logic o_busy
);

  localparam int SIZE_W = $bits(o_ring_cfg[0].size_log2);
  localparam int IRQ_COUNT_W = $bits(o_ring_cfg[0].irq_count);
  localparam int IRQ_TIME_W = $bits(o_ring_cfg[0].irq_time_us);

  localparam logic [WORD_W-1:0] WORD_BASE_LO = WORD_W'(RING_BASE_LO / 4);
  localparam logic [WORD_W-1:0] WORD_BASE_HI = WORD_W'(RING_BASE_HI / 4);
  localparam logic [WORD_W-1:0] WORD_SIZE = WORD_W'(RING_SIZE / 4);
  localparam logic [WORD_W-1:0] WORD_CONTROL = WORD_W'(RING_CONTROL / 4);
  localparam logic [WORD_W-1:0] WORD_PRODUCER = WORD_W'(RING_PRODUCER / 4);
  localparam logic [WORD_W-1:0] WORD_CONSUMER = WORD_W'(RING_CONSUMER / 4);
  localparam logic [WORD_W-1:0] WORD_WRITEBACK_LO = WORD_W'(RING_WRITEBACK_LO / 4);
  localparam logic [WORD_W-1:0] WORD_WRITEBACK_HI = WORD_W'(RING_WRITEBACK_HI / 4);
  localparam logic [WORD_W-1:0] WORD_IRQ_COUNT = WORD_W'(RING_IRQ_COUNT / 4);
  localparam logic [WORD_W-1:0] WORD_IRQ_TIME = WORD_W'(RING_IRQ_TIME / 4);
  localparam logic [WORD_W-1:0] WORD_STATUS = WORD_W'(RING_STATUS / 4);
  localparam logic [WORD_W-1:0] WORD_DROPPED = WORD_W'(RING_DROPPED / 4);

  ring_cfg_t    [ NUM_RINGS-1:0] cfg_r;
  logic         [ NUM_RINGS-1:0] irq_ack_r;
  ring_cfg_t                     read_cfg;
  ring_status_t                  read_status;
  logic         [CSR_DATA_W-1:0] read_word;

  // register writes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r     <= '0;
      irq_ack_r <= '0;
    end else begin
      irq_ack_r <= '0;
      for (int ring = 0; ring < NUM_RINGS; ring++) begin
        if (i_write && (32'(i_write_ring) == ring)) begin
          case (i_write_word)
            WORD_BASE_LO: cfg_r[ring].base[31:0] <= i_write_data;
            WORD_BASE_HI: cfg_r[ring].base[63:32] <= i_write_data;
            WORD_SIZE: cfg_r[ring].size_log2 <= i_write_data[SIZE_W-1:0];
            WORD_CONTROL: cfg_r[ring].enable <= i_write_data[0];
            WORD_CONSUMER: cfg_r[ring].consumer <= i_write_data;
            WORD_WRITEBACK_LO: cfg_r[ring].writeback[31:0] <= i_write_data;
            WORD_WRITEBACK_HI: cfg_r[ring].writeback[63:32] <= i_write_data;
            WORD_IRQ_COUNT: cfg_r[ring].irq_count <= i_write_data[IRQ_COUNT_W-1:0];
            WORD_IRQ_TIME: cfg_r[ring].irq_time_us <= i_write_data[IRQ_TIME_W-1:0];
            WORD_STATUS: irq_ack_r[ring] <= i_write_data[RING_STATUS_IRQ];
            default: ;
          endcase
        end
      end
    end
  end

  assign o_ring_cfg = cfg_r;
  assign o_ring_irq_ack = irq_ack_r;
  assign o_busy = (irq_ack_r != '0);

  // register reads, registered
  assign read_cfg = cfg_r[i_read_ring];
  assign read_status = i_ring_status[i_read_ring];

  always_comb begin
    case (i_read_word)
      WORD_BASE_LO: read_word = read_cfg.base[31:0];
      WORD_BASE_HI: read_word = read_cfg.base[63:32];
      WORD_SIZE: read_word = CSR_DATA_W'(read_cfg.size_log2);
      WORD_CONTROL: read_word = CSR_DATA_W'(read_cfg.enable);
      WORD_PRODUCER: read_word = read_status.producer;
      WORD_CONSUMER: read_word = read_cfg.consumer;
      WORD_WRITEBACK_LO: read_word = read_cfg.writeback[31:0];
      WORD_WRITEBACK_HI: read_word = read_cfg.writeback[63:32];
      WORD_IRQ_COUNT: read_word = CSR_DATA_W'(read_cfg.irq_count);
      WORD_IRQ_TIME: read_word = CSR_DATA_W'(read_cfg.irq_time_us);
      WORD_STATUS: read_word = CSR_DATA_W'({read_status.irq, read_status.stopped});
      WORD_DROPPED: read_word = read_status.dropped;
      default: read_word = '0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    o_read_data <= read_word;
  end

`ifndef SYNTHESIS
  property p_ack_follows_status_write;
    @(posedge i_clk) disable iff (!i_rst_n) (irq_ack_r != '0) |-> $onehot(
        irq_ack_r
    ) && $past(
        i_write && (i_write_word == WORD_STATUS)
    );
  endproperty
  a_ack_follows_status_write :
  assert property (p_ack_follows_status_write);
`endif

endmodule
