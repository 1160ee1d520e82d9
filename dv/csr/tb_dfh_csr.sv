module tb_dfh_csr;
  import dfh_pkg::*;

  localparam int MAX_CYCLES = 2_000_000;
  localparam int ACCESS_TIMEOUT = 20_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // address map, as the register tables give it
  localparam logic [19:0] A_ID = 20'h00000;
  localparam logic [19:0] A_VERSION = 20'h00004;
  localparam logic [19:0] A_CAPABILITY = 20'h00008;
  localparam logic [19:0] A_CONTROL = 20'h0000C;
  localparam logic [19:0] A_STATUS = 20'h00010;
  localparam logic [19:0] A_IRQ_STATUS = 20'h00014;
  localparam logic [19:0] A_IRQ_ENABLE = 20'h00018;
  localparam logic [19:0] A_CLASS_SHARE = 20'h0001C;
  localparam logic [19:0] A_WATERMARK = 20'h00020;
  localparam logic [19:0] A_HALTED_CHANNEL = 20'h00024;
  localparam logic [19:0] A_LKP_KEY_SRC = 20'h00040;
  localparam logic [19:0] A_LKP_KEY_DST = 20'h00044;
  localparam logic [19:0] A_LKP_KEY_PORT = 20'h00048;
  localparam logic [19:0] A_LKP_VALUE = 20'h0004C;
  localparam logic [19:0] A_LKP_COMMAND = 20'h00050;
  localparam logic [19:0] A_LKP_RESULT = 20'h00054;
  localparam logic [19:0] A_LKP_ENTRIES = 20'h00058;
  localparam logic [19:0] A_CH_COMMAND = 20'h00060;
  localparam logic [19:0] A_CH_COMMAND_STATUS = 20'h00064;
  localparam logic [19:0] A_PMU_CONTROL = 20'h00080;
  localparam logic [19:0] A_PMU_STATUS = 20'h00084;
  localparam logic [19:0] A_PMU_IDLE = 20'h00088;
  localparam logic [19:0] A_GAP_STATUS = 20'h00028;

  typedef enum int {
    K_UNMAPPED,
    K_GLOBAL,
    K_PORT_COUNTER,
    K_RING,
    K_RECOVERY,
    K_DESCRIPTOR,
    K_CHANNEL,
    K_STATUS,
    K_COUNTER
  } kind_e;

  typedef enum int {
    W_NONE,
    W_PORT_COUNTER,
    W_COUNTER
  } watch_e;

  // clock, reset and the unit's ports
  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = ~clk;

  logic                                                  awvalid;
  logic                                                  awready;
  logic         [           19:0]                        awaddr;
  logic         [            2:0]                        awprot;
  logic                                                  wvalid;
  logic                                                  wready;
  logic         [           31:0]                        wdata;
  logic         [            3:0]                        wstrb;
  logic                                                  bvalid;
  logic                                                  bready;
  logic         [            1:0]                        bresp;
  logic                                                  arvalid;
  logic                                                  arready;
  logic         [           19:0]                        araddr;
  logic         [            2:0]                        arprot;
  logic                                                  rvalid;
  logic                                                  rready;
  logic         [           31:0]                        rdata;
  logic         [            1:0]                        rresp;
  logic                                                  units_init_done;
  logic                                                  init_done;
  logic                                                  lkp_cmd_valid;
  logic                                                  lkp_cmd_ready;
  lkp_cmd_t                                              lkp_cmd;
  logic                                                  lkp_reply_valid;
  lkp_reply_t                                            lkp_reply;
  logic         [           11:0]                        lkp_entries;
  logic                                                  tbl_valid;
  logic                                                  tbl_ready;
  logic                                                  tbl_write;
  logic                                                  tbl_desc;
  logic         [  CHANNEL_W-1:0]                        tbl_index;
  logic         [            2:0]                        tbl_word;
  logic         [           31:0]                        tbl_wdata;
  logic                                                  tbl_rvalid;
  logic         [           31:0]                        tbl_rdata;
  logic         [ WATERMARK_W-1:0]                       watermark;
  logic         [     GAP_REC_W:0]                         free_records = 9'd200;
  logic         [           31:0]                        pmu_status_value = 32'h5A0F_3C81;
  logic                                                  gating = 1'b1;
  logic                                                  test_mode = 1'b0;
  logic         [PMU_CONTROL_W-1:0]                        pmu_control;
  logic         [  PMU_IDLE_W-1:0]                         pmu_idle;
  logic                                                  rcv_reg_valid;
  logic                                                  rcv_reg_ready;
  logic                                                  rcv_reg_write;
  logic         [           12:0]                        rcv_reg_addr;
  logic         [           31:0]                        rcv_reg_wdata;
  logic                                                  rcv_reg_rvalid;
  logic         [           31:0]                        rcv_reg_rdata;
  logic                                                  event_valid;
  logic                                                  event_ready;
  seq_event_t                                            event_out;
  logic                                                  status_valid;
  chan_status_t                                          status_in;
  logic                                                  quiesced_valid;
  logic         [  CHANNEL_W-1:0]                        quiesced_channel;
  logic                                                  halt_valid;
  logic         [  CHANNEL_W-1:0]                        halt_channel;
  logic                                                  cnt_valid;
  cnt_event_t                                            cnt;
  logic                                                  fix_valid;
  cnt_fix_t                                              fix;
  logic                                                  fix_room;
  logic                                                  fix_busy = 1'b0;
  logic         [  NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] port_inc;
  logic         [NUM_CLASSES-1:0][                  7:0] class_share;
  ring_cfg_t    [  NUM_RINGS-1:0]                        ring_cfg;
  logic         [  NUM_RINGS-1:0]                        ring_irq_ack;
  ring_status_t [  NUM_RINGS-1:0]                        ring_status;
  logic                                                  dma_error;
  logic         [    NUM_IRQ-1:0]                        irq;

  dfh_csr dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_test_mode       (test_mode),
      .i_gating          (gating),
      .i_csr_awvalid     (awvalid),
      .o_csr_awready     (awready),
      .i_csr_awaddr      (awaddr),
      .i_csr_awprot      (awprot),
      .i_csr_wvalid      (wvalid),
      .o_csr_wready      (wready),
      .i_csr_wdata       (wdata),
      .i_csr_wstrb       (wstrb),
      .o_csr_bvalid      (bvalid),
      .i_csr_bready      (bready),
      .o_csr_bresp       (bresp),
      .i_csr_arvalid     (arvalid),
      .o_csr_arready     (arready),
      .i_csr_araddr      (araddr),
      .i_csr_arprot      (arprot),
      .o_csr_rvalid      (rvalid),
      .i_csr_rready      (rready),
      .o_csr_rdata       (rdata),
      .o_csr_rresp       (rresp),
      .i_units_init_done (units_init_done),
      .o_init_done       (init_done),
      .o_lkp_cmd_valid   (lkp_cmd_valid),
      .i_lkp_cmd_ready   (lkp_cmd_ready),
      .o_lkp_cmd         (lkp_cmd),
      .i_lkp_reply_valid (lkp_reply_valid),
      .i_lkp_reply       (lkp_reply),
      .i_lkp_entries     (lkp_entries),
      .o_tbl_valid       (tbl_valid),
      .i_tbl_ready       (tbl_ready),
      .o_tbl_write       (tbl_write),
      .o_tbl_desc        (tbl_desc),
      .o_tbl_index       (tbl_index),
      .o_tbl_word        (tbl_word),
      .o_tbl_wdata       (tbl_wdata),
      .i_tbl_rvalid      (tbl_rvalid),
      .i_tbl_rdata       (tbl_rdata),
      .o_rcv_reg_valid   (rcv_reg_valid),
      .i_rcv_reg_ready   (rcv_reg_ready),
      .o_rcv_reg_write   (rcv_reg_write),
      .o_rcv_reg_addr    (rcv_reg_addr),
      .o_rcv_reg_wdata   (rcv_reg_wdata),
      .i_rcv_reg_rvalid  (rcv_reg_rvalid),
      .i_rcv_reg_rdata   (rcv_reg_rdata),
      .o_event_valid     (event_valid),
      .i_event_ready     (event_ready),
      .o_event           (event_out),
      .i_status_valid    (status_valid),
      .i_status          (status_in),
      .i_quiesced_valid  (quiesced_valid),
      .i_quiesced_channel(quiesced_channel),
      .i_halt_valid      (halt_valid),
      .i_halt_channel    (halt_channel),
      .i_cnt_valid       (cnt_valid),
      .i_cnt             (cnt),
      .i_port_cnt_inc    (port_inc),
      .i_fix_valid       (fix_valid),
      .i_fix             (fix),
      .o_fix_room        (fix_room),
      .i_fix_busy        (fix_busy),
      .o_class_share     (class_share),
      .o_ring_cfg        (ring_cfg),
      .o_ring_irq_ack    (ring_irq_ack),
      .i_ring_status     (ring_status),
      .i_dma_error       (dma_error),
      .o_irq             (irq),
      .o_watermark       (watermark),
      .i_free_records    (free_records),
      .o_pmu_control     (pmu_control),
      .o_pmu_idle        (pmu_idle),
      .i_pmu_status      (pmu_status_value)
  );

  // bookkeeping

  longint unsigned cycle = 0;
  int epoch = 0;
  int accesses = 0;
  int seed = 1;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles", cycle);
    end
  end

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  task automatic step(int n = 1);
    repeat (n) @(negedge clk);
  endtask

  // reference model of the registers

  logic [2:0] m_irq_status;
  logic [2:0] m_irq_enable;
  logic [31:0] m_class_share;
  logic [13:0] m_watermark;
  logic [1:0] m_pmu_control;
  logic [15:0] m_pmu_idle;
  logic m_halted_valid;
  logic [8:0] m_halted_channel;
  logic [31:0] m_key_src;
  logic [31:0] m_key_dst;
  logic [18:0] m_key_port;
  logic [31:0] m_lkp_value;
  logic m_lkp_busy;
  logic [31:0] m_lkp_result;
  logic [31:0] m_ch_command;
  logic m_ch_busy;
  logic m_ch_done;
  logic m_ch_settle;

  logic [63:0] m_ring_base[NUM_RINGS];
  logic [4:0] m_ring_size[NUM_RINGS];
  logic m_ring_enable[NUM_RINGS];
  logic [31:0] m_ring_consumer[NUM_RINGS];
  logic [63:0] m_ring_writeback[NUM_RINGS];
  logic [15:0] m_ring_irq_count[NUM_RINGS];
  logic [23:0] m_ring_irq_time[NUM_RINGS];

  logic [31:0] m_channel_table[NUM_CHANNELS][8];
  logic [31:0] m_desc_table[NUM_DESCRIPTORS][8];

  logic [31:0] m_port_count[NUM_PORTS][NUM_PORT_COUNTERS];
  logic [63:0] m_count[NUM_CHANNELS][8];

  logic m_snap_valid;
  int m_snap_channel;
  chan_status_t m_snap;

  logic m_latch_valid;
  localparam int RCV_WORDS = 'h2000 / 4;
  logic [31:0] m_recovery[RCV_WORDS];
  int m_latch_channel;
  int m_latch_counter;
  logic [31:0] m_latch_high;

  task automatic model_reset();
    m_irq_status = '0;
    m_irq_enable = '0;
    m_class_share = 32'h0808_0808;
    m_watermark = 14'd7936;
    m_pmu_control = '0;
    m_pmu_idle = 16'd256;
    m_halted_valid = 1'b0;
    m_halted_channel = '0;
    m_key_src = '0;
    m_key_dst = '0;
    m_key_port = '0;
    m_lkp_value = '0;
    m_lkp_busy = 1'b0;
    m_lkp_result = '0;
    m_ch_command = '0;
    m_ch_busy = 1'b0;
    m_ch_done = 1'b0;
    m_ch_settle = 1'b0;
    for (int r = 0; r < NUM_RINGS; r++) begin
      m_ring_base[r] = '0;
      m_ring_size[r] = '0;
      m_ring_enable[r] = '0;
      m_ring_consumer[r] = '0;
      m_ring_writeback[r] = '0;
      m_ring_irq_count[r] = '0;
      m_ring_irq_time[r] = '0;
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 0; w < 8; w++) begin
        m_channel_table[c][w] = '0;
        for (int k = 0; k < 8; k++) m_count[c][k] = '0;
      end
    end
    for (int d = 0; d < NUM_DESCRIPTORS; d++) begin
      for (int w = 0; w < 8; w++) m_desc_table[d][w] = '0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PORT_COUNTERS; k++) m_port_count[p][k] = '0;
    end
    for (int w = 0; w < RCV_WORDS; w++) m_recovery[w] = '0;
    m_snap_valid  = 1'b0;
    m_latch_valid = 1'b0;
  endtask

  function automatic kind_e kind_of(logic [19:0] addr);
    logic [19:0] a;
    a = {addr[19:2], 2'b00};
    if (a < 20'h01000) begin
      case (a)
        A_ID, A_VERSION, A_CAPABILITY, A_CONTROL, A_STATUS, A_IRQ_STATUS, A_IRQ_ENABLE,
        A_CLASS_SHARE, A_WATERMARK, A_HALTED_CHANNEL, A_LKP_KEY_SRC, A_LKP_KEY_DST,
        A_LKP_KEY_PORT, A_LKP_VALUE, A_LKP_COMMAND, A_LKP_RESULT, A_LKP_ENTRIES,
        A_CH_COMMAND, A_CH_COMMAND_STATUS, A_PMU_CONTROL, A_PMU_STATUS, A_PMU_IDLE,
        A_GAP_STATUS:
        return K_GLOBAL;
        default: return K_UNMAPPED;
      endcase
    end
    if (a >= 20'h01000 && a < 20'h01200) return K_PORT_COUNTER;
    if (a >= 20'h02000 && a < 20'h02400) return (a[5:0] <= 6'h2C) ? K_RING : K_UNMAPPED;
    if (a >= 20'h03000 && a < 20'h03200) return K_RECOVERY;
    if (a >= 20'h04000 && a < 20'h04400) return K_RECOVERY;
    if (a >= 20'h08000 && a < 20'h08800) return K_DESCRIPTOR;
    if (a >= 20'h10000 && a < 20'h14000) return K_CHANNEL;
    if (a >= 20'h20000 && a < 20'h24000) return K_STATUS;
    if (a >= 20'h40000 && a < 20'h48000) return K_COUNTER;
    return K_UNMAPPED;
  endfunction

  function automatic bit held_kind(kind_e kind);
    return kind inside {K_DESCRIPTOR, K_CHANNEL, K_STATUS, K_COUNTER};
  endfunction

  function automatic logic [31:0] expected_global(logic [19:0] addr);
    case ({
      addr[19:2], 2'b00
    })
      A_ID: return 32'h4446_4831;
      A_VERSION: return 32'h0001_0000;
      A_CAPABILITY: return {8'd16, 8'd8, 4'd0, 1'b1, 1'b1, 1'b1, 9'd256};
      A_STATUS: return {29'd0, m_ch_busy, m_lkp_busy, init_done};
      A_IRQ_STATUS: return {29'd0, m_irq_status};
      A_IRQ_ENABLE: return {29'd0, m_irq_enable};
      A_CLASS_SHARE: return m_class_share;
      A_WATERMARK: return {18'd0, m_watermark};
      A_HALTED_CHANNEL: return {m_halted_valid, 22'd0, m_halted_channel};
      A_LKP_KEY_SRC: return m_key_src;
      A_LKP_KEY_DST: return m_key_dst;
      A_LKP_KEY_PORT: return {13'd0, m_key_port};
      A_LKP_VALUE: return m_lkp_value;
      A_LKP_COMMAND: return {31'd0, m_lkp_busy};
      A_LKP_RESULT: return m_lkp_result;
      A_LKP_ENTRIES: return {20'd0, lkp_entries};
      A_CH_COMMAND: return m_ch_command;
      A_CH_COMMAND_STATUS: return {30'd0, m_ch_done, m_ch_busy};
      A_PMU_CONTROL: return {30'd0, m_pmu_control};
      A_PMU_STATUS: return pmu_status_value;
      A_PMU_IDLE: return {16'd0, m_pmu_idle};
      A_GAP_STATUS: return {7'd0, free_records, 7'd0, free_records};
      default: return '0;
    endcase
  endfunction

  function automatic bit global_writable(logic [19:0] addr);
    case ({
      addr[19:2], 2'b00
    })
      A_CONTROL, A_IRQ_STATUS, A_IRQ_ENABLE, A_CLASS_SHARE, A_WATERMARK, A_LKP_KEY_SRC,
      A_LKP_KEY_DST, A_LKP_KEY_PORT, A_LKP_VALUE, A_LKP_COMMAND, A_CH_COMMAND, A_PMU_CONTROL,
      A_PMU_IDLE:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // plain global write, commands excluded
  task automatic model_global_write(logic [19:0] addr, logic [31:0] data);
    case ({
      addr[19:2], 2'b00
    })
      A_IRQ_STATUS: begin
        m_irq_status = m_irq_status & ~data[2:0];
        if (data[1]) begin
          m_halted_valid   = 1'b0;
          m_halted_channel = '0;
        end
      end
      A_IRQ_ENABLE:   m_irq_enable = data[2:0];
      A_CLASS_SHARE:  m_class_share = data;
      A_WATERMARK:    m_watermark = data[13:0];
      A_PMU_CONTROL:  m_pmu_control = data[1:0];
      A_PMU_IDLE:     m_pmu_idle = data[15:0];
      A_LKP_KEY_SRC:  m_key_src = data;
      A_LKP_KEY_DST:  m_key_dst = data;
      A_LKP_KEY_PORT: m_key_port = data[18:0];
      A_LKP_VALUE:    m_lkp_value = data & 32'h0003_01FF;
      default:        ;
    endcase
  endtask

  function automatic logic [31:0] expected_ring(int r, int offset);
    case (offset)
      'h00: return m_ring_base[r][31:0];
      'h04: return m_ring_base[r][63:32];
      'h08: return {27'd0, m_ring_size[r]};
      'h0C: return {31'd0, m_ring_enable[r]};
      'h10: return ring_status[r].producer;
      'h14: return m_ring_consumer[r];
      'h18: return m_ring_writeback[r][31:0];
      'h1C: return m_ring_writeback[r][63:32];
      'h20: return {16'd0, m_ring_irq_count[r]};
      'h24: return {8'd0, m_ring_irq_time[r]};
      'h28: return {30'd0, ring_status[r].irq, ring_status[r].stopped};
      'h2C: return ring_status[r].dropped;
      default: return '0;
    endcase
  endfunction

  function automatic bit ring_writable(int offset);
    return !(offset inside {'h10, 'h2C});
  endfunction

  int ack_count[NUM_RINGS];
  int ack_expected[NUM_RINGS];

  task automatic model_ring_write(int r, int offset, logic [31:0] data);
    case (offset)
      'h00: m_ring_base[r][31:0] = data;
      'h04: m_ring_base[r][63:32] = data;
      'h08: m_ring_size[r] = data[4:0];
      'h0C: m_ring_enable[r] = data[0];
      'h14: m_ring_consumer[r] = data;
      'h18: m_ring_writeback[r][31:0] = data;
      'h1C: m_ring_writeback[r][63:32] = data;
      'h20: m_ring_irq_count[r] = data[15:0];
      'h24: m_ring_irq_time[r] = data[23:0];
      'h28: if (data[1]) ack_expected[r]++;
      default: ;
    endcase
  endtask

  function automatic logic [31:0] status_word(chan_status_t s, int word);
    case (word)
      0: return s.frontier[31:0];
      1: return s.frontier[63:32];
      2: return s.high_mark[31:0];
      3: return s.high_mark[63:32];
      4: return s.skew_ns;
      5: return s.last_a_ns;
      6: return s.last_b_ns;
      default: return {25'd0, s.a_stale, s.halted, s.quiesced, s.session_valid, s.open_gaps};
    endcase
  endfunction

  // counter sources and their model

  bit cnt_on = 0;
  int cnt_density = 60;
  int cnt_same = 60;
  int cnt_channels[$];
  int last_cnt_channel = 0;
  int slot = 0;
  bit port_on = 0;
  int port_density = 20;
  bit touched[NUM_CHANNELS];

  // a forced event or pulse goes out at the next falling edge, whatever the density
  bit cnt_force = 0;
  int cnt_force_channel;
  bit port_force = 0;
  int port_force_port;
  int port_force_counter;

  always @(negedge clk) begin
    slot = (slot + 1) % 8;
    cnt_valid = 1'b0;
    cnt = cnt_event_t'({$urandom, $urandom, $urandom, $urandom});
    if (cnt_force && rst_n && init_done) begin
      cnt_valid = 1'b1;
      cnt.channel = CHANNEL_W'(cnt_force_channel);
      cnt.packet = 1'b1;
      cnt.lost = 64'h1_0000_0003;
      cnt_force = 0;
    end else if (cnt_on && rst_n && init_done && (slot != 7) && chance(cnt_density)) begin
      cnt_valid = 1'b1;
      if (!chance(cnt_same)) begin
        if (cnt_channels.size() > 0 && chance(80)) begin
          last_cnt_channel = cnt_channels[$urandom%cnt_channels.size()];
        end else begin
          last_cnt_channel = urange(0, NUM_CHANNELS - 1);
        end
      end
      cnt.channel = CHANNEL_W'(last_cnt_channel);
      cnt.packet = chance(80);
      cnt.duplicate = chance(20);
      cnt.gap = chance(20);
      cnt.recovered = chance(70) ? '0 : chance(50) ? 16'hFFFF : COUNT_W'($urandom);
      case ($urandom % 5)
        0: cnt.lost = {32'd0, $urandom};
        1: cnt.lost = 64'hFFFF_FFFF;
        2: cnt.lost = {$urandom % 4, $urandom};
        default: cnt.lost = '0;
      endcase
    end
    port_inc = '0;
    if (port_force && rst_n) begin
      port_inc[port_force_port][port_force_counter] = 1'b1;
      port_force = 0;
    end else if (port_on && rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < NUM_PORT_COUNTERS; k++) begin
          port_inc[p][k] = chance(port_density);
        end
      end
    end
  end

  // Corrections as dfh_out sends them: a release is selected only while the room, registered,
  // is high, and its correction arrives five cycles later. The busy flag is raised from the
  // selection until the correction is sent. The model takes a correction at its selection, so a
  // read after a quiesce is done must see it. With fix_late set, a few corrections at a time
  // arrive up to eight cycles later, so that only the busy flag orders them before a quiesce.
  bit fix_on = 0;
  bit fix_late = 0;
  int fix_density = 50;
  bit fix_room_r = 1'b1;
  cnt_fix_t fix_line[$];
  int fix_delay[$];
  longint fixes_sent = 0;
  longint fix_room_low = 0;
  longint fix_beside_update = 0;

  always @(negedge clk) begin
    fix_valid = 1'b0;
    fix = cnt_fix_t'({$urandom, $urandom, $urandom});
    if (fix_line.size() != 0 && fix_delay[0] <= 0) begin
      fix_valid = 1'b1;
      fix = fix_line.pop_front();
      void'(fix_delay.pop_front());
    end
    foreach (fix_delay[i]) fix_delay[i]--;
    if (fix_on && rst_n && init_done && fix_room_r && chance(fix_density) &&
        !(fix_late && fix_line.size() >= 3)) begin
      cnt_fix_t item = '0;
      item.channel = CHANNEL_W'(cnt_channels[$urandom%cnt_channels.size()]);
      case ($urandom % 4)
        0: item.lost = {32'd0, $urandom};
        1: item.recovered = COUNT_W'($urandom);
        2: begin
          item.lost = 64'(urange(1, 50));
          item.recovered = 16'hFFFF;
        end
        default: item.lost = {$urandom % 4, $urandom};
      endcase
      fix_line.push_back(item);
      fix_delay.push_back(fix_late ? 4 + urange(0, 8) : 4);
      touched[item.channel] = 1'b1;
      m_count[item.channel][6] -= 64'(item.recovered);
      m_count[item.channel][7] -= item.lost;
    end
    fix_busy = fix_valid || (fix_line.size() != 0);
  end

  always @(posedge clk) begin
    fix_room_r <= fix_room;
    if (rst_n && !fix_room) fix_room_low++;
    if (rst_n && fix_valid) fixes_sent++;
    if (rst_n && dut.fix_valid && cnt_valid) fix_beside_update++;
  end

  always @(posedge clk) begin
    if (rst_n && cnt_valid) begin
      touched[cnt.channel] = 1'b1;
      m_count[cnt.channel][32'(cnt.line)] += 64'(cnt.packet);
      m_count[cnt.channel][4] += 64'(cnt.duplicate);
      m_count[cnt.channel][5] += 64'(cnt.gap);
      m_count[cnt.channel][6] += 64'(cnt.recovered);
      m_count[cnt.channel][7] += cnt.lost;
    end
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int k = 0; k < NUM_PORT_COUNTERS; k++) begin
          m_port_count[p][k] += 32'(port_inc[p][k]);
        end
      end
    end
  end

  // values a counter read may return, collected from its address phase to its data phase
  watch_e watch_kind = W_NONE;
  int watch_index;
  int watch_counter;
  logic [63:0] watch_values[$];

  task automatic watch_sample();
    case (watch_kind)
      W_PORT_COUNTER: watch_values.push_back(64'(m_port_count[watch_index][watch_counter]));
      W_COUNTER: watch_values.push_back(m_count[watch_index][watch_counter]);
      default: ;
    endcase
  endtask

  // response side of a stand-in port, read data after a random delay
  task automatic respond(input int ready_percent, input bit read_pending,
                         input logic [31:0] read_value, ref int read_delay, output logic ready,
                         output logic rvalid, output logic [31:0] rdata);
    ready  = rst_n && chance(ready_percent);
    rvalid = 1'b0;
    rdata  = $urandom;
    if (read_pending) begin
      if (read_delay == 0) begin
        rvalid = 1'b1;
        rdata  = read_value;
      end else begin
        read_delay--;
      end
    end
  endtask

  // table port of dfh_hdr

  logic [31:0] hdr_channel[NUM_CHANNELS][8];
  logic [31:0] hdr_desc[NUM_DESCRIPTORS][8];
  int tbl_ready_percent = 60;
  bit tbl_read_pending = 0;
  int tbl_read_delay;
  logic [31:0] tbl_read_value;
  int tbl_requests = 0;

  task automatic hdr_clear();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int w = 0; w < 8; w++) hdr_channel[c][w] = '0;
    end
    for (int d = 0; d < NUM_DESCRIPTORS; d++) begin
      for (int w = 0; w < 8; w++) hdr_desc[d][w] = '0;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      tbl_read_pending <= 0;
    end else begin
      if (tbl_valid && !init_done) $fatal(1, "table request before initialization completed");
      if (tbl_valid && tbl_read_pending) $fatal(1, "table request while a read is outstanding");
      if (tbl_valid && tbl_ready) begin
        tbl_requests++;
        if (tbl_desc && (tbl_index >= NUM_DESCRIPTORS))
          $fatal(1, "descriptor index %0d", tbl_index);
        if (tbl_write) begin
          if (tbl_desc) hdr_desc[tbl_index][tbl_word] = tbl_wdata;
          else hdr_channel[tbl_index][tbl_word] = tbl_wdata;
        end else begin
          tbl_read_pending <= 1;
          tbl_read_delay <= urange(0, 6);
          tbl_read_value <= tbl_desc ? hdr_desc[tbl_index][tbl_word] : hdr_channel[tbl_index][tbl_word];
        end
      end
      if (tbl_read_pending && tbl_rvalid) tbl_read_pending <= 0;
    end
  end

  always @(negedge clk) begin
    respond(tbl_ready_percent, tbl_read_pending, tbl_read_value, tbl_read_delay, tbl_ready,
            tbl_rvalid, tbl_rdata);
  end

  // stand-in for the register window of dfh_rcv, a plain memory with random delays

  logic [31:0] rcv_mem[RCV_WORDS];
  int rcv_ready_percent = 50;
  bit rcv_read_pending = 0;
  int rcv_read_delay;
  logic [31:0] rcv_read_value;
  int rcv_requests = 0;

  task automatic rcv_clear();
    for (int w = 0; w < RCV_WORDS; w++) rcv_mem[w] = '0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rcv_read_pending <= 0;
    end else begin
      if (rcv_reg_valid && rcv_read_pending) $fatal(1, "recovery request while a read is outstanding");
      if (rcv_reg_valid && rcv_reg_ready) begin
        rcv_requests++;
        if ((rcv_reg_addr[1:0] != 0) || !((rcv_reg_addr < 13'h0200) ||
            ((rcv_reg_addr >= 13'h1000) && (rcv_reg_addr < 13'h1400)))) begin
          $fatal(1, "recovery request at offset %h", rcv_reg_addr);
        end
        if (rcv_reg_write) begin
          rcv_mem[rcv_reg_addr>>2] = rcv_reg_wdata;
        end else begin
          rcv_read_pending <= 1;
          rcv_read_delay <= urange(0, 4);
          rcv_read_value <= rcv_mem[rcv_reg_addr>>2];
        end
      end
      if (rcv_read_pending && rcv_reg_rvalid) rcv_read_pending <= 0;
    end
  end

  always @(negedge clk) begin
    respond(rcv_ready_percent, rcv_read_pending, rcv_read_value, rcv_read_delay, rcv_reg_ready,
            rcv_reg_rvalid, rcv_reg_rdata);
  end

  // channel pipeline events

  int event_ready_percent = 60;
  bit status_pending = 0;
  int status_channel;
  int status_delay;
  int status_events = 0;
  chan_status_t last_status;
  int quiesce_events = 0;
  int reset_events = 0;
  int last_command_channel;
  bit quiesce_pending = 0;
  int quiesce_channel;
  bit quiesce_auto = 1;
  bit quiesce_release = 0;
  int quiesce_delay;
  bit stray_quiesce = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      status_pending  <= 0;
      quiesce_pending <= 0;
    end else begin
      if (event_valid && event_ready) begin
        if (event_out.gap_record != '0 || event_out.arg != '0) $fatal(1, "event with arguments");
        case (event_out.kind)
          EVENT_STATUS_READ: begin
            if (status_pending) $fatal(1, "second status read while one is pending");
            status_pending <= 1;
            status_channel <= event_out.channel;
            status_delay   <= urange(0, 12);
            status_events++;
          end
          EVENT_QUIESCE: begin
            quiesce_pending <= 1;
            quiesce_channel <= event_out.channel;
            quiesce_delay   <= urange(1, 40);
            last_command_channel = event_out.channel;
            quiesce_events++;
          end
          EVENT_CHANNEL_RESET: begin
            last_command_channel = event_out.channel;
            reset_events++;
          end
          default: $fatal(1, "unexpected event kind %0d", event_out.kind);
        endcase
      end
      if (status_valid) status_pending <= 0;
      if (quiesced_valid && (quiesced_channel == CHANNEL_W'(quiesce_channel))) quiesce_pending <= 0;
    end
  end

  always @(negedge clk) begin
    event_ready = rst_n && chance(event_ready_percent);
    status_valid = 1'b0;
    status_in = chan_status_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
    quiesced_valid = 1'b0;
    quiesced_channel = CHANNEL_W'($urandom);
    if (status_pending) begin
      if (status_delay == 0) begin
        status_valid = 1'b1;
        status_in.channel = CHANNEL_W'(status_channel);
        last_status = status_in;
      end else begin
        status_delay--;
      end
    end
    if (quiesce_pending) begin
      if (stray_quiesce && chance(10)) begin
        quiesced_valid   = 1'b1;
        quiesced_channel = CHANNEL_W'(quiesce_channel + urange(1, NUM_CHANNELS - 1));
      end else if (quiesce_auto || quiesce_release) begin
        if (quiesce_delay == 0) begin
          quiesced_valid   = 1'b1;
          quiesced_channel = CHANNEL_W'(quiesce_channel);
          quiesce_release  = 0;
        end else begin
          quiesce_delay--;
        end
      end
    end
  end

  // Corrections sent and not yet applied. Each is applied in the first cycle, two after it is
  // sent, without a counter event and with no earlier correction waiting. A quiesce is done
  // after its report once the busy flag of the cycle before is low and none is pending.
  longint unsigned fix_pending[$];
  bit fix_busy_before = 0;
  int settle_with_pending = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      fix_pending.delete();
      fix_busy_before = 0;
    end else begin
      if (m_ch_settle && !fix_busy_before && fix_pending.size() == 0) begin
        m_ch_settle = 1'b0;
        m_ch_busy = 1'b0;
        m_ch_done = 1'b1;
      end
      if (m_ch_busy && !m_ch_settle && (m_ch_command[17:16] == 2'd1) && quiesced_valid &&
          (quiesced_channel == m_ch_command[8:0]) && quiesce_pending) begin
        m_ch_settle = 1'b1;
        if (fix_busy || fix_pending.size() != 0) settle_with_pending++;
      end
      if (fix_pending.size() != 0 && fix_pending[0] <= cycle && !cnt_valid && init_done) begin
        void'(fix_pending.pop_front());
      end
      if (fix_valid) fix_pending.push_back(cycle + 2);
      fix_busy_before = fix_busy;
    end
  end

  // lookup engine

  int lkp_ready_percent = 50;
  bit lkp_pending = 0;
  lkp_cmd_t lkp_seen;
  int lkp_commands = 0;
  bit lkp_auto = 1;
  bit lkp_release = 0;
  int lkp_delay;
  lkp_reply_t lkp_answer;

  always @(posedge clk) begin
    if (!rst_n) begin
      lkp_pending <= 0;
    end else begin
      if (lkp_cmd_valid && lkp_cmd_ready) begin
        if (lkp_pending) $fatal(1, "lookup command while one is pending");
        lkp_pending <= 1;
        lkp_seen = lkp_cmd;
        lkp_delay <= urange(0, 30);
        lkp_commands++;
      end
      if (lkp_reply_valid) lkp_pending <= 0;
    end
  end

  always @(negedge clk) begin
    lkp_cmd_ready   = rst_n && units_init_done && chance(lkp_ready_percent);
    lkp_reply_valid = 1'b0;
    lkp_reply       = lkp_reply_t'($urandom);
    if (lkp_pending && (lkp_auto || lkp_release)) begin
      if (lkp_delay == 0) begin
        lkp_reply_valid = 1'b1;
        lkp_reply = lkp_reply_t'($urandom);
        lkp_answer = lkp_reply;
        lkp_release = 0;
      end else begin
        lkp_delay--;
      end
    end
  end

  // the model follows the engine reply at the edge that samples it
  always @(posedge clk) begin
    if (rst_n && lkp_reply_valid && m_lkp_busy) begin
      m_lkp_busy = 1'b0;
      m_irq_status[2] = 1'b1;
      m_lkp_result = {4'd0, 2'd0, 1'b0, 9'd0, 7'd0, 1'b1, 6'd0, lkp_reply.status};
      if ((lkp_seen.op == LKP_OP_SEARCH) && (lkp_reply.status == LKP_STATUS_OK)) begin
        m_lkp_result[24:16] = lkp_reply.value.channel;
        m_lkp_result[27:26] = lkp_reply.value.line;
      end
    end
    if (rst_n && m_ch_busy) begin
      if ((m_ch_command[17:16] == 2'd2) && event_valid && event_ready &&
          (event_out.kind == EVENT_CHANNEL_RESET)) begin
        m_ch_busy = 1'b0;
        m_ch_done = 1'b1;
      end
    end
    if (rst_n && dma_error) m_irq_status[0] = 1'b1;
    if (rst_n && halt_valid) begin
      m_irq_status[1]  = 1'b1;
      m_halted_valid   = 1'b1;
      m_halted_channel = halt_channel;
    end
  end

  // interrupt and output checks

  always begin
    @(negedge clk);
    #3;
    if (rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (irq[r] !== ring_status[r].irq) $fatal(1, "ring %0d interrupt level", r);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int r = 0; r < NUM_RINGS; r++) begin
        if (ring_irq_ack[r]) ack_count[r]++;
      end
    end
  end

  task automatic check_outputs();
    if (watermark !== m_watermark || pmu_control !== m_pmu_control || pmu_idle !== m_pmu_idle) begin
      $fatal(1, "watermark or power manager output differs from its register");
    end
    for (int r = 0; r < NUM_RINGS; r++) begin
      if (ring_cfg[r].enable !== m_ring_enable[r] || ring_cfg[r].base !== m_ring_base[r] ||
          ring_cfg[r].size_log2 !== m_ring_size[r] || ring_cfg[r].consumer !== m_ring_consumer[r] ||
          ring_cfg[r].writeback !== m_ring_writeback[r] ||
          ring_cfg[r].irq_count !== m_ring_irq_count[r] ||
          ring_cfg[r].irq_time_us !== m_ring_irq_time[r]) begin
        $fatal(1, "ring %0d configuration output differs from its registers", r);
      end
      if (ack_count[r] != ack_expected[r]) begin
        $fatal(1, "ring %0d: %0d acknowledge pulses, expected %0d", r, ack_count[r],
               ack_expected[r]);
      end
    end
    if (class_share !== m_class_share) $fatal(1, "class share output %h", class_share);
    if (irq[NUM_RINGS] !== |(m_irq_status & m_irq_enable)) begin
      $fatal(1, "block interrupt %b, status %b enable %b", irq[NUM_RINGS], m_irq_status,
             m_irq_enable);
    end
  endtask

  // axi4-lite master with random timing

  task automatic drive_idle();
    awvalid = 1'b0;
    awaddr  = 20'($urandom);
    awprot  = 3'($urandom);
    wvalid  = 1'b0;
    wdata   = $urandom;
    wstrb   = 4'($urandom);
    bready  = 1'b0;
    arvalid = 1'b0;
    araddr  = 20'($urandom);
    arprot  = 3'($urandom);
    rready  = 1'b0;
  endtask

  // prompt accesses start at once and take their response at once
  bit prompt = 0;

  function automatic int delay();
    if (prompt) return 0;
    return chance(50) ? 0 : chance(70) ? urange(1, 3) : urange(4, 12);
  endfunction

  task automatic axi_write(logic [19:0] addr, logic [31:0] data, logic [3:0] strb,
                           output logic [1:0] resp, output bit aborted);
    int my_epoch = epoch;
    bit done_aw = 0;
    bit done_w = 0;
    resp = 'x;
    aborted = 0;
    fork
      begin
        repeat (delay()) step();
        if (epoch == my_epoch) begin
          awvalid = 1'b1;
          awaddr  = addr;
          awprot  = 3'($urandom);
          for (int t = 0;; t++) begin
            bit hs;
            #1;
            hs = awready;
            step();
            if (epoch != my_epoch) break;
            if (hs) begin
              done_aw = 1;
              awvalid = 1'b0;
              awaddr  = 20'($urandom);
              break;
            end
            if (t > ACCESS_TIMEOUT) $fatal(1, "write address to %h not accepted", addr);
          end
        end
      end
      begin
        repeat (delay()) step();
        if (epoch == my_epoch) begin
          wvalid = 1'b1;
          wdata  = data;
          wstrb  = strb;
          for (int t = 0;; t++) begin
            bit hs;
            #1;
            hs = wready;
            step();
            if (epoch != my_epoch) break;
            if (hs) begin
              done_w = 1;
              wvalid = 1'b0;
              wdata  = $urandom;
              break;
            end
            if (t > ACCESS_TIMEOUT) $fatal(1, "write data to %h not accepted", addr);
          end
        end
      end
      begin
        for (int t = 0;; t++) begin
          bit hs;
          if (epoch != my_epoch) break;
          bready = prompt || chance(60);
          #1;
          hs = bvalid && bready;
          if (bvalid && !(done_aw && done_w)) $fatal(1, "write response before address and data");
          if (hs) resp = bresp;
          step();
          if (hs) begin
            bready = 1'b0;
            break;
          end
          if (t > ACCESS_TIMEOUT) $fatal(1, "no write response from %h", addr);
        end
      end
    join
    if (epoch != my_epoch) aborted = 1;
    accesses++;
  endtask

  task automatic axi_read(logic [19:0] addr, output logic [31:0] data, output logic [1:0] resp,
                          output bit aborted);
    int my_epoch = epoch;
    bit done_ar = 0;
    data = 'x;
    resp = 'x;
    aborted = 0;
    watch_values.delete();
    fork
      begin
        repeat (delay()) step();
        if (epoch == my_epoch) begin
          arvalid = 1'b1;
          araddr  = addr;
          arprot  = 3'($urandom);
          for (int t = 0;; t++) begin
            bit hs;
            #1;
            hs = arready;
            step();
            if (epoch != my_epoch) break;
            if (hs) begin
              watch_sample();
              done_ar = 1;
              arvalid = 1'b0;
              araddr  = 20'($urandom);
              break;
            end
            if (t > ACCESS_TIMEOUT) $fatal(1, "read address %h not accepted", addr);
          end
        end
      end
      begin
        for (int t = 0;; t++) begin
          bit hs;
          if (epoch != my_epoch) break;
          rready = prompt || chance(60);
          #2;
          if (done_ar) watch_sample();
          hs = rvalid && rready;
          if (rvalid && !done_ar) $fatal(1, "read data before its address");
          if (hs) begin
            data = rdata;
            resp = rresp;
          end
          step();
          if (hs) begin
            rready = 1'b0;
            break;
          end
          if (t > ACCESS_TIMEOUT) $fatal(1, "no read data from %h", addr);
        end
      end
    join
    if (epoch != my_epoch) aborted = 1;
    accesses++;
  endtask

  // checked accesses
  //
  // Every access is queued to one of two servers, one per direction, because Verilator inlines a
  // task at each call site and the bus tasks would otherwise be compiled hundreds of times.

  typedef enum int {
    OP_MODEL,
    OP_EXPECT,
    OP_VALUE,
    OP_RAW
  } op_e;

  typedef struct {
    op_e         op;
    logic [19:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    logic [31:0] want_data;
    logic [1:0]  want_resp;
  } request_t;

  typedef enum int {
    CHECK_NONE,
    CHECK_EXACT,
    CHECK_PORT_COUNTER,
    CHECK_COUNTER,
    CHECK_STATUS
  } check_e;

  request_t read_queue[$];
  request_t write_queue[$];
  int read_issued = 0;
  int read_served = 0;
  int write_issued = 0;
  int write_served = 0;
  logic [31:0] read_result;
  logic [1:0] read_result_resp;
  logic [1:0] write_result_resp;

  task automatic issue_read(request_t request, output logic [31:0] data, output logic [1:0] resp);
    int ticket = read_issued++;
    read_queue.push_back(request);
    wait (read_served > ticket);
    data = read_result;
    resp = read_result_resp;
  endtask

  task automatic issue_write(request_t request, output logic [1:0] resp);
    int ticket = write_issued++;
    write_queue.push_back(request);
    wait (write_served > ticket);
    resp = write_result_resp;
  endtask

  task automatic expect_write(logic [19:0] addr, logic [31:0] data, logic [1:0] want,
                              logic [3:0] strb = 4'hF);
    logic [1:0] resp;
    issue_write('{OP_EXPECT, addr, data, strb, 0, want}, resp);
  endtask

  task automatic expect_read(logic [19:0] addr, logic [31:0] want, logic [1:0] want_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    issue_read('{OP_EXPECT, addr, 0, 0, want, want_resp}, data, resp);
  endtask

  task automatic read_value(logic [19:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    issue_read('{OP_VALUE, addr, 0, 0, 0, OKAY}, data, resp);
  endtask

  task automatic model_access(logic [19:0] addr, bit is_write, logic [31:0] data, logic [3:0] strb);
    logic [31:0] value;
    logic [ 1:0] resp;
    if (is_write) issue_write('{OP_MODEL, addr, data, strb, 0, OKAY}, resp);
    else issue_read('{OP_MODEL, addr, 0, 0, 0, OKAY}, value, resp);
  endtask

  task automatic raw_read(logic [19:0] addr);
    logic [31:0] value;
    logic [ 1:0] resp;
    issue_read('{OP_RAW, addr, 0, 0, 0, OKAY}, value, resp);
  endtask

  task automatic raw_write(logic [19:0] addr, logic [31:0] data);
    logic [1:0] resp;
    issue_write('{OP_RAW, addr, data, 4'hF, 0, OKAY}, resp);
  endtask

  task automatic partial_strobe(output logic [3:0] strb);
    do strb = 4'($urandom); while (strb == 4'hF);
  endtask

  // expected response of a write, from the register tables
  function automatic logic [1:0] write_response(logic [19:0] addr, logic [3:0] strb);
    kind_e kind = kind_of(addr);
    logic [19:0] a = {addr[19:2], 2'b00};
    if (strb != 4'hF) return SLVERR;
    case (kind)
      K_UNMAPPED, K_PORT_COUNTER, K_STATUS, K_COUNTER: return SLVERR;
      K_GLOBAL: return global_writable(a) ? OKAY : SLVERR;
      K_RING: return ring_writable(a[5:0]) ? OKAY : SLVERR;
      default: return OKAY;
    endcase
  endfunction

  task automatic model_write_effect(logic [19:0] addr, logic [31:0] data);
    kind_e kind = kind_of(addr);
    logic [19:0] a = {addr[19:2], 2'b00};
    case (kind)
      K_GLOBAL: model_global_write(a, data);
      K_RING: model_ring_write((a - 20'h02000) >> 6, a[5:0], data);
      K_DESCRIPTOR: m_desc_table[(a-20'h08000)>>5][a[4:2]] = data;
      K_CHANNEL: m_channel_table[(a-20'h10000)>>5][a[4:2]] = data;
      K_RECOVERY: m_recovery[(a-20'h03000)>>2] = data;
      default: ;
    endcase
  endtask

  task automatic check_table_word(logic [19:0] addr);
    kind_e kind = kind_of(addr);
    logic [19:0] a = {addr[19:2], 2'b00};
    int index;
    logic [31:0] stored;
    logic [31:0] model;
    if (kind == K_DESCRIPTOR) begin
      index  = (a - 20'h08000) >> 5;
      stored = hdr_desc[index][a[4:2]];
      model  = m_desc_table[index][a[4:2]];
    end else if (kind == K_CHANNEL) begin
      index  = (a - 20'h10000) >> 5;
      stored = hdr_channel[index][a[4:2]];
      model  = m_channel_table[index][a[4:2]];
    end else if (kind == K_RECOVERY) begin
      stored = rcv_mem[(a-20'h03000)>>2];
      model  = m_recovery[(a-20'h03000)>>2];
    end else begin
      return;
    end
    if (stored !== model) $fatal(1, "table word at %h holds %h, expected %h", a, stored, model);
  endtask

  initial begin : write_server
    forever begin
      request_t request;
      logic [1:0] resp;
      logic [1:0] want;
      bit aborted;
      wait (write_queue.size() > 0);
      request = write_queue.pop_front();
      if (request.op == OP_MODEL) begin
        logic [19:0] a = {request.addr[19:2], 2'b00};
        if (a == A_LKP_COMMAND || a == A_CH_COMMAND)
          $fatal(1, "model writes do not issue commands");
        want = write_response(request.addr, request.strb);
      end else begin
        want = request.want_resp;
      end
      axi_write(request.addr, request.data, request.strb, resp, aborted);
      if (request.op != OP_RAW) begin
        if (aborted) $fatal(1, "write to %h aborted", request.addr);
        if (resp !== want) begin
          $fatal(1, "write %h = %h strobe %h: response %b, expected %b", request.addr,
                 request.data, request.strb, resp, want);
        end
      end
      if (request.op == OP_MODEL) begin
        if (want == OKAY) model_write_effect(request.addr, request.data);
        check_table_word(request.addr);
      end
      write_result_resp = resp;
      write_served++;
    end
  end

  int status_before;

  // expected read, or the kind of check that needs the values seen during the access
  task automatic prepare_read(logic [19:0] addr, output check_e check, output logic [31:0] want,
                              output logic [1:0] want_resp);
    kind_e kind = kind_of(addr);
    logic [19:0] a = {addr[19:2], 2'b00};
    check = CHECK_EXACT;
    want = '0;
    want_resp = OKAY;
    case (kind)
      K_UNMAPPED: want_resp = SLVERR;
      K_GLOBAL: begin
        want = expected_global(a);
        if (a == A_STATUS) check = CHECK_STATUS;
      end
      K_RING: want = expected_ring((a - 20'h02000) >> 6, a[5:0]);
      K_RECOVERY: want = m_recovery[(a-20'h03000)>>2];
      K_DESCRIPTOR: want = m_desc_table[(a-20'h08000)>>5][a[4:2]];
      K_CHANNEL: want = m_channel_table[(a-20'h10000)>>5][a[4:2]];
      K_PORT_COUNTER: begin
        check = CHECK_PORT_COUNTER;
        watch_kind = W_PORT_COUNTER;
        watch_index = (a - 20'h01000) >> 6;
        watch_counter = a[5:2];
      end
      K_COUNTER: begin
        int channel = (a - 20'h40000) >> 6;
        int counter = a[5:3];
        if (a[2] && m_latch_valid && m_latch_channel == channel && m_latch_counter == counter) begin
          want = m_latch_high;
          m_latch_valid = 0;
        end else begin
          check = CHECK_COUNTER;
          watch_kind = W_COUNTER;
          watch_index = channel;
          watch_counter = counter;
        end
      end
      K_STATUS: begin
        check = CHECK_NONE;
        status_before = status_events;
      end
      default: ;
    endcase
  endtask

  task automatic finish_read(logic [19:0] addr, check_e check, logic [31:0] value);
    logic [19:0] a = {addr[19:2], 2'b00};
    bit found = 0;
    watch_kind = W_NONE;
    case (check)
      CHECK_PORT_COUNTER: begin
        foreach (watch_values[i]) if (watch_values[i][31:0] == value) found = 1;
        if (!found) begin
          $fatal(1, "port %0d counter %0d read %0d, expected %0d to %0d", watch_index,
                 watch_counter, value, watch_values[0], watch_values[$]);
        end
      end
      CHECK_COUNTER: begin
        bit high = a[2];
        foreach (watch_values[i]) begin
          if ((high ? watch_values[i][63:32] : watch_values[i][31:0]) == value) begin
            if (!high && !found) begin
              m_latch_valid = 1;
              m_latch_channel = watch_index;
              m_latch_counter = watch_counter;
              m_latch_high = watch_values[i][63:32];
            end
            found = 1;
          end
        end
        if (!found) begin
          $fatal(1, "channel %0d counter %0d %s word %h, expected one of %0d values from %h to %h",
                 watch_index, watch_counter, high ? "high" : "low", value, watch_values.size(),
                 watch_values[0], watch_values[$]);
        end
      end
      CHECK_STATUS: begin
        if (value !== expected_global(a))
          $fatal(1, "STATUS %h, expected %h", value, expected_global(a));
      end
      default: ;
    endcase
  endtask

  task automatic finish_status_read(logic [19:0] addr, logic [31:0] value);
    logic [19:0] a = {addr[19:2], 2'b00};
    int channel = (a - 20'h20000) >> 5;
    int word = a[4:2];
    bit fresh = (word == 0) || !m_snap_valid || (m_snap_channel != channel);
    if (fresh) begin
      if (status_events != status_before + 1) begin
        $fatal(1, "status read of %h sent %0d events", addr, status_events - status_before);
      end
      if (status_channel != channel)
        $fatal(1, "status event for channel %0d, read of %0d", status_channel, channel);
      m_snap_valid = 1;
      m_snap_channel = channel;
      m_snap = last_status;
    end else if (status_events != status_before) begin
      $fatal(1, "status word %0d of the snapshot channel took a new snapshot", word);
    end
    if (value !== status_word(m_snap, word)) begin
      $fatal(1, "status word %0d of channel %0d: %h, expected %h", word, channel, value,
             status_word(m_snap, word));
    end
  endtask

  initial begin : read_server
    forever begin
      request_t request;
      logic [31:0] value;
      logic [1:0] resp;
      logic [31:0] want;
      logic [1:0] want_resp;
      check_e check;
      bit aborted;
      wait (read_queue.size() > 0);
      request = read_queue.pop_front();
      check = CHECK_NONE;
      want = request.want_data;
      want_resp = request.want_resp;
      if (request.op == OP_EXPECT) check = CHECK_EXACT;
      if (request.op == OP_MODEL) prepare_read(request.addr, check, want, want_resp);
      axi_read(request.addr, value, resp, aborted);
      if (request.op != OP_RAW) begin
        if (aborted) $fatal(1, "read of %h aborted", request.addr);
        if (resp !== want_resp) begin
          $fatal(1, "read %h: response %b, expected %b", request.addr, resp, want_resp);
        end
        if (check == CHECK_EXACT && value !== want) begin
          $fatal(1, "read %h: %h, expected %h", request.addr, value, want);
        end
        if (request.op == OP_MODEL && kind_of(request.addr) == K_STATUS) begin
          finish_status_read(request.addr, value);
        end else begin
          finish_read(request.addr, check, value);
        end
      end
      watch_kind = W_NONE;
      read_result = value;
      read_result_resp = resp;
      read_served++;
    end
  end

  // reset and initialization

  int init_delay = 0;

  task automatic apply_reset(int cycles, int units_delay);
    reset_begin(cycles);
    reset_end(units_delay);
  endtask

  task automatic reset_begin(int cycles);
    rst_n = 1'b0;
    epoch++;
    drive_idle();
    units_init_done = 1'b0;
    cnt_on = 0;
    port_on = 0;
    quiesce_release = 0;
    lkp_release = 0;
    repeat (cycles) begin
      #1;
      if (awready || wready || arready || bvalid || rvalid)
        $fatal(1, "axi handshake signal during reset");
      step();
    end
    model_reset();
    hdr_clear();
    rcv_clear();
    for (int r = 0; r < NUM_RINGS; r++) begin
      ack_count[r] = 0;
      ack_expected[r] = 0;
    end
  endtask

  task automatic reset_end(int units_delay);
    init_delay = units_delay;
    rst_n = 1'b1;
  endtask

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n && !units_init_done) begin
        if (init_delay == 0) units_init_done = 1'b1;
        else init_delay--;
      end
    end
  end

  task automatic wait_init();
    for (int t = 0; !init_done; t++) begin
      if (t > 20_000) $fatal(1, "initialization did not complete");
      step();
    end
  endtask

  // tests

  task automatic test_reset_values();
    logic [19:0] globals[$] = '{
        A_ID,
        A_VERSION,
        A_CAPABILITY,
        A_CONTROL,
        A_STATUS,
        A_IRQ_STATUS,
        A_IRQ_ENABLE,
        A_CLASS_SHARE,
        A_WATERMARK,
        A_HALTED_CHANNEL,
        A_LKP_KEY_SRC,
        A_LKP_KEY_DST,
        A_LKP_KEY_PORT,
        A_LKP_VALUE,
        A_LKP_COMMAND,
        A_LKP_RESULT,
        A_LKP_ENTRIES,
        A_CH_COMMAND,
        A_CH_COMMAND_STATUS,
        A_PMU_CONTROL,
        A_PMU_STATUS
    };
    // plain registers answer while the walk runs
    foreach (globals[i]) begin
      model_access(globals[i], 0, 0, 0);
      if (init_done) $fatal(1, "initialization completed too early for this test");
    end
    expect_read(A_STATUS, 32'h0);
    expect_read(A_CLASS_SHARE, 32'h0808_0808);
    expect_read(A_WATERMARK, 32'd7936);
    for (int r = 0; r < NUM_RINGS; r++) begin
      model_access(20'h02000 + 20'(r * 'h40 + 'h0C), 0, 0, 0);
    end
    check_outputs();
  endtask

  // a held-off access on one channel does not stop the other
  task automatic test_init_holdoff();
    bit read_done = 0;
    bit write_done = 0;
    logic [19:0] held_reads[2] = '{20'h20000 + 20'h10 * 7, 20'h40000 + 20'h10 * 9};
    apply_reset(urange(2, 6), urange(1500, 2500));
    fork
      begin
        expect_read(20'h10000 + 20'h20 * 5 + 4, 32'h0);
        if (!init_done) $fatal(1, "table read answered during initialization");
        read_done = 1;
      end
      begin
        step(urange(0, 20));
        for (int i = 0; i < 12; i++) begin
          logic [19:0] addr = chance(50) ? A_LKP_KEY_SRC : A_WATERMARK;
          model_access(addr, 1, $urandom, 4'hF);
          if (read_done) $fatal(1, "table read answered during initialization");
        end
      end
    join_any
    wait fork;
    if (!read_done) $fatal(1, "held table read never finished");

    // status and counter reads wait for the walk too
    foreach (held_reads[i]) begin
      logic [31:0] value;
      apply_reset(urange(2, 6), urange(1500, 2500));
      read_value(held_reads[i], value);
      if (!init_done) $fatal(1, "read of %h answered during initialization", held_reads[i]);
    end

    // write side held, read side free
    apply_reset(urange(2, 6), urange(1500, 2500));
    fork
      begin
        expect_write(20'h08000 + 20'h20 * 3 + 8, 32'hA5A5_0001, OKAY);
        if (!init_done) $fatal(1, "table write answered during initialization");
        m_desc_table[3][2] = 32'hA5A5_0001;
        write_done = 1;
      end
      begin
        step(urange(0, 20));
        for (int i = 0; i < 12; i++) begin
          model_access(chance(50) ? A_ID : A_VERSION, 0, 0, 0);
          if (write_done) $fatal(1, "table write answered during initialization");
        end
      end
    join
    expect_read(20'h08000 + 20'h20 * 3 + 8, 32'hA5A5_0001);
  endtask

  // initialization takes the own walk and the other units
  task automatic test_init_timing();
    longint unsigned start;
    apply_reset(urange(2, 6), 0);
    start = cycle;
    while (!init_done) begin
      step();
      if (cycle - start > 600) $fatal(1, "counter walk did not finish");
    end
    if (cycle - start < NUM_CHANNELS)
      $fatal(1, "initialization done after %0d cycles", cycle - start);
    expect_read(A_STATUS, 32'h1);
  endtask

  // the fewest free gap records since the last read, then the current count again
  task automatic test_gap_status();
    free_records = 9'd200;
    step(2);
    expect_read(A_GAP_STATUS, {7'd0, 9'd200, 7'd0, 9'd200});
    free_records = 9'd3;
    step(2);
    free_records = 9'd0;
    step(1);
    free_records = 9'd150;
    step(2);
    expect_read(A_GAP_STATUS, {7'd0, 9'd0, 7'd0, 9'd150});
    step(2);
    expect_read(A_GAP_STATUS, {7'd0, 9'd150, 7'd0, 9'd150});
    free_records = 9'd200;
    step(2);
    expect_read(A_GAP_STATUS, {7'd0, 9'd150, 7'd0, 9'd200});
    step(2);
  endtask

  task automatic test_globals();
    logic [19:0] rw[$] = '{
        A_CONTROL,
        A_IRQ_ENABLE,
        A_CLASS_SHARE,
        A_WATERMARK,
        A_LKP_KEY_SRC,
        A_LKP_KEY_DST,
        A_LKP_KEY_PORT,
        A_LKP_VALUE,
        A_PMU_CONTROL,
        A_PMU_IDLE
    };
    logic [19:0] ro[$] = '{
        A_ID,
        A_VERSION,
        A_CAPABILITY,
        A_STATUS,
        A_HALTED_CHANNEL,
        A_LKP_RESULT,
        A_LKP_ENTRIES,
        A_CH_COMMAND_STATUS,
        A_PMU_STATUS,
        A_GAP_STATUS
    };
    logic [19:0] unmapped[$] = '{
        20'h0003C,
        20'h0005C,
        20'h00068,
        20'h0007C,
        20'h0008C,
        20'h00FFC,
        20'h01200,
        20'h01FFC,
        20'h02030,
        20'h0203C,
        20'h023F0,
        20'h02400,
        20'h03200,
        20'h04400,
        20'h07FFC,
        20'h08800,
        20'h0FFFC,
        20'h14000,
        20'h1FFFC,
        20'h24000,
        20'h3FFFC,
        20'h48000,
        20'hFFFFC
    };
    for (int i = 0; i < 60; i++) begin
      logic [19:0] addr = rw[$urandom%rw.size()];
      logic [ 3:0] strb;
      lkp_entries = 12'($urandom);
      model_access(addr, 1, $urandom, 4'hF);
      model_access(addr, 0, 0, 0);
      partial_strobe(strb);
      model_access(addr, 1, $urandom, strb);
      model_access(addr, 0, 0, 0);
      addr = ro[$urandom%ro.size()];
      model_access(addr, 1, $urandom, 4'hF);
      model_access(addr, 0, 0, 0);
      check_outputs();
    end
    foreach (unmapped[i]) begin
      model_access(unmapped[i], 0, 0, 0);
      model_access(unmapped[i], 1, $urandom, 4'hF);
    end
    for (int i = 0; i < 200; i++) begin
      logic [19:0] addr = 20'($urandom) & 20'hFFFFC;
      if (kind_of(addr) == K_UNMAPPED) begin
        model_access(addr, 0, 0, 0);
        model_access(addr, 1, $urandom, 4'hF);
      end
    end
    // recovery ranges are forwarded to the recovery port
    for (int i = 0; i < 20; i++) begin
      logic [19:0] session_word = 20'h03000 + 20'(urange(0, 'h1FF) & ~3);
      logic [19:0] template_word = 20'h04000 + 20'(urange(0, 'h3FF) & ~3);
      logic [19:0] addr = chance(50) ? session_word : template_word;
      model_access(addr, 1, $urandom, 4'hF);
      model_access(addr, 0, 0, 0);
    end
    // the low address bits do not select a register
    expect_read(A_VERSION | 20'h3, 32'h0001_0000);
  endtask

  task automatic test_tables();
    for (int i = 0; i < 300; i++) begin
      bit desc = chance(40);
      int index = desc ? urange(0, NUM_DESCRIPTORS - 1) : urange(0, NUM_CHANNELS - 1);
      int word = urange(0, 7);
      logic [19:0] addr = (desc ? 20'h08000 : 20'h10000) + 20'(index * 'h20 + word * 4);
      if (chance(60)) begin
        logic [3:0] strb = 4'hF;
        if (chance(15)) partial_strobe(strb);
        model_access(addr, 1, $urandom, strb);
      end else begin
        model_access(addr, 0, 0, 0);
      end
    end
    // concurrent read and write of the table port
    for (int i = 0; i < 40; i++) begin
      int c = urange(0, NUM_CHANNELS - 1);
      logic [31:0] data = $urandom;
      fork
        model_access(20'h10000 + 20'(c * 'h20 + 4 * urange(0, 3)), 1, data, 4'hF);
        model_access(20'h10000 + 20'(((c + 1) % NUM_CHANNELS) * 'h20 + 4 * urange(4, 7)), 0, 0, 0);
      join
    end
  endtask

  task automatic test_status();
    stray_quiesce = 0;
    for (int i = 0; i < 200; i++) begin
      int channel = chance(30) ? urange(0, NUM_CHANNELS - 1) : urange(0, 3);
      int word = chance(25) ? 0 : urange(1, 7);
      model_access(20'h20000 + 20'(channel * 'h20 + word * 4), chance(10), $urandom, 4'hF);
    end
  endtask

  // start a lookup command, with the engine reply held back
  task automatic lookup_command(lkp_op_e op);
    m_key_src   = $urandom;
    m_key_dst   = $urandom;
    m_key_port  = 19'($urandom);
    m_lkp_value = $urandom & 32'h0003_01FF;
    expect_write(A_LKP_KEY_SRC, m_key_src, OKAY);
    expect_write(A_LKP_KEY_DST, m_key_dst, OKAY);
    expect_write(A_LKP_KEY_PORT, {13'($urandom), m_key_port}, OKAY);
    expect_write(A_LKP_VALUE, m_lkp_value | ($urandom & ~32'h0003_01FF), OKAY);
    // the reply can arrive before the write response
    if (op != LKP_OP_NONE) begin
      m_lkp_busy   = 1;
      m_lkp_result = '0;
    end
    expect_write(A_LKP_COMMAND, {30'($urandom), op}, OKAY);
  endtask

  task automatic test_lookup();
    lkp_auto = 0;
    for (int i = 0; i < 30; i++) begin
      lkp_op_e op = lkp_op_e'(urange(0, 3));
      int commands_before = lkp_commands;
      lookup_command(op);
      if (op == LKP_OP_NONE) begin
        step(20);
        if (lkp_commands != commands_before) $fatal(1, "command 0 started the engine");
        expect_read(A_STATUS, 32'h1);
        continue;
      end
      expect_read(A_STATUS, 32'h3);
      expect_read(A_LKP_COMMAND, 32'h1);
      expect_read(A_LKP_RESULT, 32'h0);
      // a second command and an unrelated register while busy
      expect_write(A_LKP_COMMAND, 32'h3, SLVERR);
      model_access(A_LKP_KEY_SRC, 1, $urandom, 4'hF);
      while (lkp_commands == commands_before) step();
      if (lkp_seen.op !== op) $fatal(1, "lookup command op %0d, expected %0d", lkp_seen.op, op);
      lkp_release = 1;
      while (m_lkp_busy) step();
      step(2);
      expect_read(A_LKP_RESULT, m_lkp_result);
      expect_read(A_STATUS, 32'h1);
      if (chance(50)) m_irq_enable = 3'b100;
      else m_irq_enable = 3'b011;
      expect_write(A_IRQ_ENABLE, {29'($urandom), m_irq_enable}, OKAY);
      check_outputs();
      expect_read(A_IRQ_STATUS, {29'd0, m_irq_status});
      model_access(A_IRQ_STATUS, 1, 32'h4, 4'hF);
      check_outputs();
    end
    lkp_auto = 1;
  endtask

  // the command fields come from the key registers as they were at the command write
  lkp_cmd_t lkp_expected;
  always @(posedge clk) begin
    if (rst_n && lkp_cmd_valid && lkp_cmd_ready) begin
      lkp_expected.key.src_ip = m_key_src;
      lkp_expected.key.dst_ip = m_key_dst;
      lkp_expected.key.dst_port = m_key_port[15:0];
      lkp_expected.key.port = m_key_port[18:16];
      lkp_expected.value.channel = m_lkp_value[8:0];
      lkp_expected.value.line = line_e'(m_lkp_value[17:16]);
    end
  end

  task automatic test_lookup_fields();
    lkp_auto = 1;
    for (int i = 0; i < 20; i++) begin
      lookup_command(lkp_op_e'(urange(1, 3)));
      while (m_lkp_busy) step();
      if (lkp_seen.key !== lkp_expected.key || lkp_seen.value !== lkp_expected.value) begin
        $fatal(1, "lookup command key or value differs from the registers");
      end
      step(2);
      expect_read(A_LKP_RESULT, m_lkp_result);
    end
  endtask

  task automatic channel_command(int command, int channel, logic [1:0] want = OKAY);
    logic [31:0] value = {14'($urandom), 2'(command), 7'($urandom), 9'(channel)};
    if (want == OKAY) begin
      m_ch_command = value & 32'h0003_01FF;
      if (command == 1 || command == 2) begin
        m_ch_busy = 1;
        m_ch_done = 0;
      end
    end
    expect_write(A_CH_COMMAND, value, want);
  endtask

  task automatic test_channel_command();
    quiesce_auto  = 0;
    stray_quiesce = 1;
    for (int i = 0; i < 40; i++) begin
      int command = chance(10) ? 0 : urange(1, 2);
      int channel = urange(0, NUM_CHANNELS - 1);
      int quiesces = quiesce_events;
      int resets = reset_events;
      if (command == 2) event_ready_percent = 0;
      channel_command(command, channel);
      if (command == 0) begin
        step(10);
        expect_read(A_CH_COMMAND_STATUS, {30'd0, m_ch_done, 1'b0});
        expect_read(A_CH_COMMAND, m_ch_command);
        continue;
      end
      expect_read(A_CH_COMMAND_STATUS, 32'h1);
      expect_read(A_STATUS, 32'h5);
      channel_command(urange(1, 2), urange(0, NUM_CHANNELS - 1), SLVERR);
      expect_read(A_CH_COMMAND, m_ch_command);
      // a status read shares the event port with the command
      if (chance(50)) begin
        event_ready_percent = 60;
        model_access(20'h20000 + 20'(urange(0, NUM_CHANNELS - 1) * 'h20), 0, 0, 0);
      end
      event_ready_percent = 60;
      if (command == 1) begin
        while (quiesce_events == quiesces) step();
        step(urange(0, 30));
        expect_read(A_CH_COMMAND_STATUS, 32'h1);
        quiesce_release = 1;
      end
      for (int t = 0; m_ch_busy; t++) begin
        step();
        if (t > 2000) $fatal(1, "channel command never completed");
      end
      if (last_command_channel != channel)
        $fatal(1, "command event for channel %0d", last_command_channel);
      if (quiesce_events + reset_events != quiesces + resets + 1) $fatal(1, "command events");
      step(2);
      expect_read(A_CH_COMMAND_STATUS, 32'h2);
      expect_read(A_STATUS, 32'h1);
    end
    quiesce_auto = 1;
    stray_quiesce = 0;
    event_ready_percent = 60;
  endtask

  task automatic test_interrupts();
    for (int i = 0; i < 60; i++) begin
      int what = urange(0, 3);
      @(negedge clk);
      case (what)
        0: dma_error = 1'b1;
        1: begin
          halt_valid   = 1'b1;
          halt_channel = CHANNEL_W'($urandom);
        end
        default: ;
      endcase
      step();
      dma_error  = 1'b0;
      halt_valid = 1'b0;
      step();
      check_outputs();
      model_access(A_IRQ_STATUS, 0, 0, 0);
      model_access(A_HALTED_CHANNEL, 0, 0, 0);
      case ($urandom % 3)
        0: model_access(A_IRQ_STATUS, 1, $urandom, 4'hF);
        1: model_access(A_IRQ_ENABLE, 1, $urandom, 4'hF);
        default: model_access(A_IRQ_STATUS, 1, $urandom, 4'h3);
      endcase
      check_outputs();
      model_access(A_HALTED_CHANNEL, 0, 0, 0);
    end
  endtask

  task automatic randomize_ring_status();
    for (int r = 0; r < NUM_RINGS; r++) begin
      ring_status[r] = ring_status_t'({$urandom, $urandom, $urandom});
    end
  endtask

  task automatic test_rings();
    for (int i = 0; i < 300; i++) begin
      int r = urange(0, NUM_RINGS - 1);
      int offset = 4 * urange(0, 11);
      logic [19:0] addr = 20'h02000 + 20'(r * 'h40 + offset);
      if (chance(10)) randomize_ring_status();
      if (chance(55)) begin
        logic [3:0] strb = 4'hF;
        if (chance(10)) partial_strobe(strb);
        model_access(addr, 1, $urandom, strb);
      end else begin
        model_access(addr, 0, 0, 0);
      end
      step(2);
      check_outputs();
    end
  endtask

  task automatic test_port_counters();
    port_on = 1;
    for (int round = 0; round < 3; round++) begin
      port_density = (round == 0) ? 90 : (round == 1) ? 30 : 5;
      for (int i = 0; i < 120; i++) begin
        logic [19:0] addr = 20'h01000 + 20'(urange(0, 7) * 'h40 + 4 * urange(0, 15));
        model_access(addr, chance(10), $urandom, 4'hF);
      end
    end
    // quiet, every counter exactly
    port_on = 0;
    step(4);
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int k = 0; k < NUM_PORT_COUNTERS; k++) begin
        expect_read(20'h01000 + 20'(p * 'h40 + k * 4), m_port_count[p][k]);
      end
    end
  endtask

  task automatic check_all_counters();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (touched[c] || chance(2)) begin
        for (int k = 0; k < 8; k++) begin
          logic [19:0] addr = 20'h40000 + 20'(c * 'h40 + k * 8);
          expect_read(addr, m_count[c][k][31:0]);
          expect_read(addr + 4, m_count[c][k][63:32]);
        end
      end
    end
    m_latch_valid = 0;
  endtask

  task automatic test_counters();
    cnt_channels = '{3, 4, 100, 511};
    foreach (touched[c]) touched[c] = 0;
    cnt_on = 1;
    for (int round = 0; round < 4; round++) begin
      cnt_density = (round == 0) ? 100 : (round == 1) ? 90 : 50;
      cnt_same = (round == 3) ? 20 : 80;
      for (int i = 0; i < 250; i++) begin
        int c = cnt_channels[$urandom%cnt_channels.size()];
        int k = urange(0, 7);
        logic [19:0] low = 20'h40000 + 20'(c * 'h40 + k * 8);
        int pattern = urange(0, 5);
        case (pattern)
          0, 1: begin
            model_access(low, 0, 0, 0);
            model_access(low + 4, 0, 0, 0);
          end
          2: model_access(low + 4, 0, 0, 0);
          3: begin
            model_access(low, 0, 0, 0);
            model_access(20'h40000 + 20'(urange(0, 511) * 'h40 + urange(0, 7) * 8), 0, 0, 0);
            model_access(low + 4, 0, 0, 0);
          end
          4: model_access(low + 4 * urange(0, 1), 1, $urandom, 4'hF);
          default: model_access(low, 0, 0, 0);
        endcase
      end
    end
    cnt_on = 0;
    step(8);
    check_all_counters();
  endtask

  // Corrections beside an update stream that leaves one cycle in eight free, with the counter
  // clock gated. They are read back once the stream has stopped and the fifo has drained.
  task automatic test_counter_fixes();
    longint sent_before = fixes_sent;
    cnt_channels = '{5, 6, 200, 511};
    foreach (touched[c]) touched[c] = 0;
    gating = 1'b1;
    cnt_same = 50;
    for (int round = 0; round < 3; round++) begin
      cnt_density = (round == 2) ? 60 : 100;
      fix_density = (round == 0) ? 100 : 30;
      cnt_on = 1;
      fix_on = 1;
      step(1500);
      fix_on = 0;
      step(8);
      cnt_on = 0;
      for (int t = 0; fix_line.size() != 0 || dut.fix_valid || dut.fix_in_valid_r; t++) begin
        step();
        if (t > 100) $fatal(1, "counter corrections not applied after %0d idle cycles", t);
      end
      step(8);
      check_all_counters();
    end
    $display("tb_dfh_csr: %0d corrections, room low in %0d cycles, %0d waited beside an update",
             fixes_sent - sent_before, fix_room_low, fix_beside_update);
    if (fix_room_low == 0 || fix_beside_update == 0) begin
      $fatal(1, "coverage hole in the counter corrections");
    end
  endtask

  // A quiesce reported while corrections wait beside an update stream shows done only once every
  // correction sent before done is applied, so the counter reads after done see them all. Every
  // other run sends late corrections up to the report and reads at once, with few updates, so
  // that the reads find free slots before the last corrections arrive.
  task automatic test_quiesce_fixes();
    int settled_before = settle_with_pending;
    quiesce_auto = 0;
    gating = 1'b1;
    cnt_same = 50;
    for (int i = 0; i < 16; i++) begin
      int channel = urange(0, NUM_CHANNELS - 1);
      int neighbour = (channel + 1) % NUM_CHANNELS;
      int quiesces = quiesce_events;
      logic [31:0] value;
      bit late = (i % 2 == 0);
      cnt_channels = '{channel, neighbour, 200};
      cnt_density = late ? 30 : (i % 4 == 3) ? 60 : 100;
      fix_density = late ? 60 : (i % 4 == 1) ? 100 : 30;
      cnt_on = 1;
      fix_on = 1;
      fix_late = late;
      channel_command(1, channel);
      while (quiesce_events == quiesces) step();
      step(urange(0, 150));
      quiesce_release = 1;
      if (late) begin
        prompt = 1;
        do @(posedge clk); while (!(quiesced_valid && (quiesced_channel == CHANNEL_W'(channel))));
        step();
      end else begin
        step(urange(0, 20));
      end
      fix_on = 0;
      for (int t = 0;; t++) begin
        read_value(A_CH_COMMAND_STATUS, value);
        if (value[1]) break;
        if (t > 200) $fatal(1, "quiesce of channel %0d not done after %0d reads", channel, t);
      end
      if (m_ch_busy) $fatal(1, "quiesce done before its corrections were applied");
      for (int k = 7; k >= 6; k--) begin
        foreach (cnt_channels[j]) begin
          logic [19:0] low = 20'h40000 + 20'(cnt_channels[j] * 'h40 + k * 8);
          model_access(low, 0, 0, 0);
          model_access(low + 4, 0, 0, 0);
        end
      end
      cnt_on = 0;
      prompt = 0;
      fix_late = 0;
      step(8);
    end
    quiesce_auto = 1;
    $display("tb_dfh_csr: %0d of 16 quiesces reported with corrections in flight",
             settle_with_pending - settled_before);
    if (settle_with_pending - settled_before < 8) begin
      $fatal(1, "coverage hole in quiesces with corrections in flight");
    end
  endtask

  // random mix of every kind of access, serial, with counters running
  task automatic random_phase(int count);
    cnt_channels = '{0, 1, 2, 300};
    cnt_on = 1;
    port_on = 1;
    port_density = 10;
    cnt_density = 70;
    for (int i = 0; i < count; i++) begin
      logic [19:0] addr;
      bit is_write = chance(40);
      logic [3:0] strb = 4'hF;
      int region = urange(0, 9);
      case (region)
        0: begin
          logic [19:0] list[$] = '{
              A_ID,
              A_CAPABILITY,
              A_CONTROL,
              A_STATUS,
              A_IRQ_STATUS,
              A_IRQ_ENABLE,
              A_CLASS_SHARE,
              A_WATERMARK,
              A_HALTED_CHANNEL,
              A_LKP_KEY_PORT,
              A_LKP_VALUE,
              A_LKP_RESULT,
              A_CH_COMMAND_STATUS,
              A_PMU_STATUS
          };
          addr = list[$urandom%list.size()];
        end
        1: addr = 20'h01000 + 20'(urange(0, 'h1FF) & ~3);
        2: addr = 20'h02000 + 20'(urange(0, 'h3FF) & ~3);
        3: addr = 20'h03000 + 20'(urange(0, 'h15FF) & ~3);
        4: addr = 20'h08000 + 20'(urange(0, 'h7FF) & ~3);
        5: addr = 20'h10000 + 20'(urange(0, 'h3FFF) & ~3);
        6: addr = 20'h20000 + 20'(urange(0, 'h7F) & ~3);
        7: addr = 20'h40000 + 20'(urange(0, 'h7FFF) & ~3);
        8: addr = 20'h40000 + 20'(urange(0, 'hFF) & ~3);
        default: addr = 20'($urandom) & ~20'h3;
      endcase
      if (addr == A_LKP_COMMAND || addr == A_CH_COMMAND) is_write = 0;
      if (addr == A_IRQ_STATUS || kind_of(addr) != K_GLOBAL || global_writable(addr)) begin
        if (chance(10)) partial_strobe(strb);
      end
      model_access(addr, is_write, $urandom, strb);
      if (chance(5)) begin
        step(2);
        check_outputs();
      end
    end
    cnt_on  = 0;
    port_on = 0;
    step(8);
    check_outputs();
  endtask

  // one write and one read in flight together, on registers the other side never touches
  task automatic concurrent_phase(int count);
    cnt_channels = '{5, 6, 7};
    cnt_on = 1;
    port_on = 1;
    cnt_density = 80;
    fork
      for (int i = 0; i < count; i++) begin
        logic [19:0] ring_word = 20'h02000 + 20'(urange(0, 7) * 'h40 + 4 * urange(0, 11));
        logic [19:0] channel_word = 20'h10000 + 20'(urange(0, 'h3FFF) & ~3);
        logic [19:0] recovery_word = 20'h03000 + 20'(urange(0, 'h1FF) & ~3);
        logic [ 3:0] strb = chance(10) ? 4'h7 : 4'hF;
        case (urange(
            0, 3
        ))
          0: model_access(ring_word, 1, $urandom, strb);
          1: model_access(channel_word, 1, $urandom, strb);
          2: model_access(recovery_word, 1, $urandom, strb);
          default: model_access(chance(50) ? A_LKP_KEY_DST : A_CLASS_SHARE, 1, $urandom, strb);
        endcase
      end
      for (int i = 0; i < count; i++) begin
        logic [19:0] ring_word = 20'h02000 + 20'(urange(8, 15) * 'h40 + 4 * urange(0, 11));
        logic [19:0] counter_word = 20'h40000 + 20'(urange(5, 7) * 'h40 + 4 * urange(0, 15));
        logic [19:0] port_word = 20'h01000 + 20'(urange(0, 'h1FF) & ~3);
        logic [19:0] status_word = 20'h20000 + 20'(urange(0, 'h7F) & ~3);
        logic [19:0] desc_word = 20'h08000 + 20'(urange(0, 'h7FF) & ~3);
        case (urange(
            0, 5
        ))
          0: model_access(ring_word, 0, 0, 0);
          1: model_access(counter_word, 0, 0, 0);
          2: model_access(port_word, 0, 0, 0);
          3: model_access(status_word, 0, 0, 0);
          4: model_access(desc_word, 0, 0, 0);
          default: model_access(chance(50) ? A_ID : A_LKP_ENTRIES, 0, 0, 0);
        endcase
      end
    join
    cnt_on  = 0;
    port_on = 0;
    step(8);
    check_outputs();
  endtask

  // clock gates of the register file and the counters

  longint unsigned regs_gated_cycles = 0;
  longint unsigned count_gated_cycles = 0;
  bit gating_toggle = 0;

  always @(posedge clk) begin
    if (rst_n && !dut.regs_clk_en) regs_gated_cycles++;
    if (rst_n && !dut.count_clk_en && !dut.port_count_clk_en) count_gated_cycles++;
  end

  always @(negedge clk) begin
    if (gating_toggle && chance(3)) gating = !gating;
  end

  // every gate closes within a few cycles of the last access or event, seen at a falling edge
  task automatic wait_gated();
    for (int t = 0;; t++) begin
      step();
      #2;
      if (!dut.regs_clk_en && !dut.count_clk_en && !dut.port_count_clk_en) break;
      if (t > 40) $fatal(1, "register file or counter clock still running after %0d idle cycles", t);
    end
  endtask

  // The first access or event after the clocks stopped goes out from the falling edge at which
  // they were seen stopped, so it arrives in the first cycle of the wake.
  task automatic test_gating();
    gating = 1'b1;
    prompt = 1;
    cnt_on = 0;
    port_on = 0;
    m_irq_enable = 3'b011;
    expect_write(A_IRQ_ENABLE, 32'h3, OKAY);
    for (int i = 0; i < 60; i++) begin
      int c = urange(0, NUM_CHANNELS - 1);
      int p = urange(0, NUM_PORTS - 1);
      int k = urange(0, NUM_PORT_COUNTERS - 1);
      logic [19:0] lost = 20'h40000 + 20'(c * 'h40 + 7 * 8);
      logic [19:0] port_counter = 20'h01000 + 20'(p * 'h40 + k * 4);
      logic [31:0] value = $urandom;
      wait_gated();
      case (i % 6)
        // inputs that changed while the clock was stopped
        0: begin
          logic [GAP_REC_W:0] fewest;
          read_value(A_GAP_STATUS, value);
          wait_gated();
          pmu_status_value = $urandom;
          free_records = 9'(urange(0, 256));
          fewest = (free_records < value[GAP_REC_W:0]) ? free_records : value[GAP_REC_W:0];
          expect_read(A_PMU_STATUS, pmu_status_value);
          wait_gated();
          expect_read(A_GAP_STATUS, {7'd0, fewest, 7'd0, free_records});
        end
        // a counter event in the first cycle, and its counter read behind it
        1: begin
          cnt_force_channel = c;
          cnt_force = 1;
          step(3);
          expect_read(lost, m_count[c][7][31:0]);
          expect_read(lost + 4, m_count[c][7][63:32]);
        end
        // a read in the first cycle, with a counter event in the cycle it is taken
        2: begin
          logic [63:0] old_count = m_count[c][7];
          logic [63:0] new_count = old_count + 64'h1_0000_0003;
          logic [31:0] high;
          cnt_force_channel = c;
          fork
            read_value(lost + 4, high);
            begin
              step();
              cnt_force = 1;
            end
          join
          if (high !== old_count[63:32] && high !== new_count[63:32]) begin
            $fatal(1, "high word %h read beside an update from %h to %h", high, old_count,
                   new_count);
          end
          step(4);
          expect_read(lost, m_count[c][7][31:0]);
          expect_read(lost + 4, m_count[c][7][63:32]);
        end
        // a port counter pulse in the first cycle
        3: begin
          port_force_port = p;
          port_force_counter = k;
          port_force = 1;
          step(3);
          expect_read(port_counter, m_port_count[p][k]);
        end
        // a write in the first cycle
        4: begin
          m_watermark = 14'(value);
          expect_write(A_WATERMARK, value, OKAY);
          check_outputs();
          wait_gated();
          expect_read(A_WATERMARK, {18'd0, m_watermark});
        end
        // interrupt sources in the first cycle
        default: begin
          if (chance(50)) begin
            dma_error = 1'b1;
          end else begin
            halt_valid   = 1'b1;
            halt_channel = CHANNEL_W'($urandom);
          end
          step();
          dma_error  = 1'b0;
          halt_valid = 1'b0;
          step();
          check_outputs();
          wait_gated();
          check_outputs();
          expect_read(A_HALTED_CHANNEL, {m_halted_valid, 22'd0, m_halted_channel});
          wait_gated();
          model_access(A_IRQ_STATUS, 1, 32'h7, 4'hF);
          check_outputs();
        end
      endcase
    end
    prompt = 0;
  endtask

  // traffic of every kind, unchecked, cut by a reset; the first cycle after it takes an access
  task automatic test_reset_mid_traffic();
    int run_epoch;
    logic [19:0] read_bases[3] = '{20'h10000, 20'h20000, 20'h40000};
    logic [19:0] write_targets[3] = '{A_LKP_COMMAND, A_CH_COMMAND, A_WATERMARK};
    wait_init();
    expect_write(A_CLASS_SHARE, 32'h1122_3344, OKAY);
    m_class_share = 32'h1122_3344;
    for (int r = 0; r < NUM_RINGS; r++) model_access(20'h02000 + 20'(r * 'h40), 1, $urandom, 4'hF);
    cnt_on = 1;
    port_on = 1;
    lkp_auto = chance(50);
    quiesce_auto = chance(50);
    run_epoch = epoch;
    fork
      begin
        while (epoch == run_epoch) begin
          raw_read(read_bases[urange(0, 2)] + 20'(urange(0, 'h3FFF) & ~3));
        end
      end
      begin
        while (epoch == run_epoch) begin
          int target = urange(0, 3);
          logic [19:0] table_word = 20'h10000 + 20'(urange(0, 'h3FFF) & ~3);
          logic [19:0] addr = (target == 3) ? table_word : write_targets[target];
          raw_write(addr, urange(1, 3) << ((addr == A_CH_COMMAND) ? 16 : 0));
        end
      end
      begin
        step(urange(5, 400));
      end
    join_any
    reset_begin(urange(1, 8));
    reset_end(urange(0, 50));
    // first cycle after reset: a read and a write are both taken at once
    drive_idle();
    arvalid = 1'b1;
    araddr  = A_CLASS_SHARE;
    awvalid = 1'b1;
    awaddr  = A_WATERMARK;
    wvalid  = 1'b1;
    wdata   = 32'h0000_1234;
    wstrb   = 4'hF;
    #1;
    if (!arready || !awready || !wready)
      $fatal(1, "access not taken in the first cycle after reset");
    step();
    arvalid = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    begin
      bit got_read = 0;
      bit got_write = 0;
      for (int t = 0; !(got_read && got_write); t++) begin
        #1;
        if (rvalid && !got_read) begin
          if (rdata !== 32'h0808_0808 || rresp !== OKAY)
            $fatal(1, "first read after reset: %h", rdata);
          got_read = 1;
        end
        if (bvalid && !got_write) begin
          if (bresp !== OKAY) $fatal(1, "first write after reset refused");
          got_write = 1;
        end
        step();
        if (got_read) rready = 1'b0;
        if (got_write) bready = 1'b0;
        if (t > 20) $fatal(1, "no answer to the first accesses after reset");
      end
    end
    wait fork;
    drive_idle();
    m_watermark = 14'h1234;
    expect_read(A_WATERMARK, 32'h1234);
    expect_read(A_STATUS, {31'd0, init_done});
    check_outputs();
    lkp_auto = 1;
    quiesce_auto = 1;
    wait_init();
    // state after reset: tables, counters and snapshot start again
    expect_read(20'h10000 + 20'(urange(0, NUM_CHANNELS - 1) * 'h20 + 4 * urange(0, 7)), 0);
    expect_read(20'h40000 + 20'(urange(0, NUM_CHANNELS - 1) * 'h40 + 4 * urange(0, 15)), 0);
    model_access(20'h20000 + 20'h24, 0, 0, 0);
    random_phase(150);
    foreach (touched[c]) touched[c] = 0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    drive_idle();
    dma_error = 1'b0;
    halt_valid = 1'b0;
    halt_channel = '0;
    lkp_entries = '0;
    units_init_done = 1'b0;
    randomize_ring_status();
    rst_n = 1'b0;
    step(3);
    apply_reset(urange(2, 6), urange(700, 1500));
    test_reset_values();
    test_init_holdoff();
    test_init_timing();
    wait_init();
    test_globals();
    test_gap_status();
    test_tables();
    test_status();
    test_lookup();
    test_lookup_fields();
    test_channel_command();
    test_interrupts();
    test_rings();
    test_port_counters();
    test_counters();
    test_counter_fixes();
    test_quiesce_fixes();
    test_gating();
    random_phase(1500);
    gating_toggle = 1;
    random_phase(300);
    gating_toggle = 0;
    gating = 1'b1;
    concurrent_phase(800);
    for (int i = 0; i < 6; i++) test_reset_mid_traffic();
    step(10);
    check_outputs();
    if (rcv_requests < 100) $fatal(1, "only %0d recovery port requests", rcv_requests);
    if (regs_gated_cycles < cycle / 10 || count_gated_cycles < cycle / 10) begin
      $fatal(1, "clocks stopped in only %0d and %0d of %0d cycles", regs_gated_cycles,
             count_gated_cycles, cycle);
    end
    $display("%0d accesses, %0d table requests, %0d recovery requests, %0d status events, %0d cycles",
             accesses, tbl_requests, rcv_requests, status_events, cycle);
    $display("register file stopped in %0d cycles, counters in %0d", regs_gated_cycles,
             count_gated_cycles);
    $display("PASS tb_dfh_csr");
    $finish;
  end

endmodule
