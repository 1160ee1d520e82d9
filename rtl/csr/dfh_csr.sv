module dfh_csr
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // axi4-lite slave
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [           2:0] i_csr_awprot,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    input  logic [CSR_DATA_W-1:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    output logic [           1:0] o_csr_bresp,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [           2:0] i_csr_arprot,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,
    output logic [CSR_DATA_W-1:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,

    // initialization walks of the other units, and the block's result
    input  logic i_units_init_done,
    output logic o_init_done,

    // lookup engine
    output logic              o_lkp_cmd_valid,
    input  logic              i_lkp_cmd_ready,
    output lkp_cmd_t          o_lkp_cmd,
    input  logic              i_lkp_reply_valid,
    input  lkp_reply_t        i_lkp_reply,
    input  logic       [11:0] i_lkp_entries,

    // channel and descriptor tables in dfh_hdr
    output logic                 o_tbl_valid,
    input  logic                 i_tbl_ready,
    output logic                 o_tbl_write,
    output logic                 o_tbl_desc,
    output logic [CHANNEL_W-1:0] o_tbl_index,
    output logic [          2:0] o_tbl_word,
    output logic [         31:0] o_tbl_wdata,
    input  logic                 i_tbl_rvalid,
    input  logic [         31:0] i_tbl_rdata,

    // recovery sessions and templates in dfh_rcv, byte offset from 0x03000
    output logic        o_rcv_reg_valid,
    input  logic        i_rcv_reg_ready,
    output logic        o_rcv_reg_write,
    output logic [12:0] o_rcv_reg_addr,
    output logic [31:0] o_rcv_reg_wdata,
    input  logic        i_rcv_reg_rvalid,
    input  logic [31:0] i_rcv_reg_rdata,

    // channel pipeline events and their answers
    output logic                         o_event_valid,
    input  logic                         i_event_ready,
    output seq_event_t                   o_event,
    input  logic                         i_status_valid,
    input  chan_status_t                 i_status,
    input  logic                         i_quiesced_valid,
    input  logic         [CHANNEL_W-1:0] i_quiesced_channel,
    input  logic                         i_halt_valid,
    input  logic         [CHANNEL_W-1:0] i_halt_channel,

    // counters
    input logic                                              i_cnt_valid,
    input cnt_event_t                                        i_cnt,
    input logic       [NUM_PORTS-1:0][NUM_PORT_COUNTERS-1:0] i_port_cnt_inc,

    // settings and status of other units
    output logic         [NUM_CLASSES-1:0][7:0] o_class_share,
    output ring_cfg_t    [  NUM_RINGS-1:0]      o_ring_cfg,
    output logic         [  NUM_RINGS-1:0]      o_ring_irq_ack,
    input  ring_status_t [  NUM_RINGS-1:0]      i_ring_status,
    input  logic                                i_dma_error,

    output logic [NUM_IRQ-1:0] o_irq,

    // gap path and power manager
    output logic [  WATERMARK_W-1:0] o_watermark,
    input  logic [     GAP_REC_W:0]  i_free_records,
    output logic [PMU_CONTROL_W-1:0] o_pmu_control,
    output logic [   PMU_IDLE_W-1:0] o_pmu_idle,
    input  logic [   CSR_DATA_W-1:0] i_pmu_status
);

  import dfh_csr_pkg::*;

  localparam int COUNTER_INDEX_W = $clog2(NUM_CHANNEL_COUNTERS);
  localparam int TABLE_WORD_W = $bits(o_tbl_word);
  localparam logic [3:0] FULL_STROBE = 4'hF;
  localparam int RCV_ADDR_W = $bits(o_rcv_reg_addr);

  typedef enum logic [2:0] {
    WR_IDLE     = 3'd0,
    WR_DISPATCH = 3'd1,
    WR_TABLE    = 3'd2,
    WR_RESPOND  = 3'd3,
    WR_RECOVERY = 3'd4
  } wr_state_e;

  typedef enum logic [3:0] {
    RD_IDLE         = 4'd0,
    RD_DISPATCH     = 4'd1,
    RD_TABLE        = 4'd2,
    RD_STATUS_SEND  = 4'd3,
    RD_STATUS_WAIT  = 4'd4,
    RD_SNAPSHOT     = 4'd5,
    RD_COUNTER_SEND = 4'd6,
    RD_COUNTER_WAIT = 4'd7,
    RD_RESPOND      = 4'd8,
    RD_REGISTER     = 4'd9,
    RD_RECOVERY     = 4'd10
  } rd_state_e;

  typedef enum logic [1:0] {
    TBL_IDLE      = 2'd0,
    TBL_REQUEST   = 2'd1,
    TBL_READ_WAIT = 2'd2
  } tbl_state_e;

  // address and data holding registers
  logic                               aw_held_r;
  logic         [     CSR_ADDR_W-1:0] aw_addr_r;
  logic                               w_held_r;
  logic         [     CSR_DATA_W-1:0] w_data_r;
  logic         [                3:0] w_strb_r;
  logic                               ar_held_r;
  logic         [     CSR_ADDR_W-1:0] ar_addr_r;

  // write engine
  wr_state_e                          wr_state_r;
  wr_state_e                          wr_state_nxt;
  access_t                            wr_access_r;
  logic         [                1:0] bresp_r;
  logic         [                1:0] bresp_nxt;
  logic                               global_write;
  logic                               global_write_busy;
  logic                               ring_write;

  // read engine
  rd_state_e                          rd_state_r;
  rd_state_e                          rd_state_nxt;
  access_t                            rd_access_r;
  logic         [                1:0] rresp_r;
  logic         [                1:0] rresp_nxt;
  logic         [     CSR_DATA_W-1:0] rdata_r;
  logic         [     CSR_DATA_W-1:0] rdata_nxt;
  logic         [     CSR_DATA_W-1:0] global_rdata;
  logic                               global_read_take;
  logic         [     CSR_DATA_W-1:0] ring_rdata;
  logic         [     CSR_DATA_W-1:0] port_cnt_rdata;

  // status snapshot
  logic                               snapshot_valid_r;
  logic         [      CHANNEL_W-1:0] snapshot_channel_r;
  chan_status_t                       snapshot_r;
  logic         [     CSR_DATA_W-1:0] snapshot_word;
  logic                               snapshot_hit;

  // counter high-word latch
  logic                               latch_valid_r;
  logic         [      CHANNEL_W-1:0] latch_channel_r;
  logic         [COUNTER_INDEX_W-1:0] latch_counter_r;
  logic         [     CSR_DATA_W-1:0] latch_high_r;
  logic                               latch_hit;
  logic                               counter_read_valid;
  logic                               counter_read_ready;
  logic                               counter_read_done;
  logic         [   2*CSR_DATA_W-1:0] counter_read_value;

  // table port
  tbl_state_e                         tbl_state_r;
  logic                               tbl_write_r;
  logic                               tbl_desc_r;
  logic         [      CHANNEL_W-1:0] tbl_index_r;
  logic         [   TABLE_WORD_W-1:0] tbl_word_r;
  logic         [     CSR_DATA_W-1:0] tbl_wdata_r;
  logic                               tbl_last_read_r;
  logic                               tbl_read_request;
  logic                               tbl_write_request;
  logic                               tbl_grant_read;
  logic                               tbl_write_done;
  logic                               tbl_read_done;

  // recovery port
  tbl_state_e                         rcv_state_r;
  logic                               rcv_write_r;
  logic         [     RCV_ADDR_W-1:0] rcv_addr_r;
  logic         [     CSR_DATA_W-1:0] rcv_wdata_r;
  logic                               rcv_last_read_r;
  logic                               rcv_read_request;
  logic                               rcv_write_request;
  logic                               rcv_grant_read;
  logic                               rcv_write_done;
  logic                               rcv_read_done;

  // event port
  logic                               event_valid_r;
  logic                               event_owner_status_r;
  seq_event_t                         event_r;
  logic                               event_last_status_r;
  logic                               event_status_request;
  logic                               ch_event_valid;
  seq_event_t                         ch_event;
  logic                               event_grant_status;
  logic                               event_sent;
  logic                               status_event_sent;
  logic                               ch_event_sent;

  logic                               walk_done;
  logic                               unused_fields;
  logic                               init_done;
  logic                               global_irq;

  assign init_done = walk_done && i_units_init_done;
  assign o_init_done = init_done;

  // nothing is accepted while reset is asserted
  assign o_csr_awready = i_rst_n && !aw_held_r;
  assign o_csr_wready = i_rst_n && !w_held_r;
  assign o_csr_arready = i_rst_n && !ar_held_r;
  assign o_csr_bvalid = i_rst_n && (wr_state_r == WR_RESPOND);
  assign o_csr_bresp = bresp_r;
  assign o_csr_rvalid = i_rst_n && (rd_state_r == RD_RESPOND);
  assign o_csr_rdata = rdata_r;
  assign o_csr_rresp = rresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r <= 1'b0;
      w_held_r  <= 1'b0;
      ar_held_r <= 1'b0;
    end else begin
      if (i_csr_awvalid && o_csr_awready) begin
        aw_held_r <= 1'b1;
      end else if (o_csr_bvalid && i_csr_bready) begin
        aw_held_r <= 1'b0;
      end
      if (i_csr_wvalid && o_csr_wready) begin
        w_held_r <= 1'b1;
      end else if (o_csr_bvalid && i_csr_bready) begin
        w_held_r <= 1'b0;
      end
      if (i_csr_arvalid && o_csr_arready) begin
        ar_held_r <= 1'b1;
      end else if (o_csr_rvalid && i_csr_rready) begin
        ar_held_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_csr_awvalid && o_csr_awready) begin
      aw_addr_r <= i_csr_awaddr;
    end
    if (i_csr_wvalid && o_csr_wready) begin
      w_data_r <= i_csr_wdata;
      w_strb_r <= i_csr_wstrb;
    end
    if (i_csr_arvalid && o_csr_arready) begin
      ar_addr_r <= i_csr_araddr;
    end
  end

  // write engine
  always_comb begin
    wr_state_nxt = wr_state_r;
    bresp_nxt = bresp_r;
    global_write = 1'b0;
    ring_write = 1'b0;
    case (wr_state_r)
      WR_IDLE: begin
        if (aw_held_r && w_held_r) begin
          wr_state_nxt = WR_DISPATCH;
        end
      end
      WR_DISPATCH: begin
        if (!wr_access_r.held || init_done) begin
          wr_state_nxt = WR_RESPOND;
          bresp_nxt = RESP_OKAY;
          if ((wr_access_r.region == REGION_UNMAPPED) || wr_access_r.read_only ||
              (w_strb_r != FULL_STROBE)) begin
            bresp_nxt = RESP_SLVERR;
          end else begin
            case (wr_access_r.region)
              REGION_GLOBAL: begin
                global_write = 1'b1;
                if (global_write_busy) begin
                  bresp_nxt = RESP_SLVERR;
                end
              end
              REGION_RING: ring_write = 1'b1;
              REGION_DESCRIPTOR, REGION_CHANNEL: wr_state_nxt = WR_TABLE;
              REGION_RECOVERY: wr_state_nxt = WR_RECOVERY;
              default: ;
            endcase
          end
        end
      end
      WR_TABLE: begin
        if (tbl_write_done) begin
          wr_state_nxt = WR_RESPOND;
        end
      end
      WR_RECOVERY: begin
        if (rcv_write_done) begin
          wr_state_nxt = WR_RESPOND;
        end
      end
      WR_RESPOND: begin
        if (i_csr_bready) begin
          wr_state_nxt = WR_IDLE;
        end
      end
      default: wr_state_nxt = WR_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_state_r <= WR_IDLE;
      bresp_r    <= RESP_OKAY;
    end else begin
      wr_state_r <= wr_state_nxt;
      bresp_r    <= bresp_nxt;
    end
    if (wr_state_r == WR_IDLE) begin
      wr_access_r <= decode(aw_addr_r);
    end
  end

  // read engine
  assign snapshot_hit = snapshot_valid_r && (snapshot_channel_r == rd_access_r.index) &&
                        (rd_access_r.word != WORD_W'(STATUS_FRONTIER_LO));
  assign latch_hit = latch_valid_r && rd_access_r.word[0] && (latch_channel_r == rd_access_r.index) &&
                     (latch_counter_r == rd_access_r.word[COUNTER_INDEX_W:1]);

  always_comb begin
    case (status_word_e'(rd_access_r.word[$bits(
        status_word_e
    )-1:0]))
      STATUS_FRONTIER_LO: snapshot_word = snapshot_r.frontier[CSR_DATA_W-1:0];
      STATUS_FRONTIER_HI: snapshot_word = snapshot_r.frontier[CSR_DATA_W+:CSR_DATA_W];
      STATUS_HIGH_MARK_LO: snapshot_word = snapshot_r.high_mark[CSR_DATA_W-1:0];
      STATUS_HIGH_MARK_HI: snapshot_word = snapshot_r.high_mark[CSR_DATA_W+:CSR_DATA_W];
      STATUS_SKEW: snapshot_word = snapshot_r.skew_ns;
      STATUS_LAST_A: snapshot_word = snapshot_r.last_a_ns;
      STATUS_LAST_B: snapshot_word = snapshot_r.last_b_ns;
      default: begin
        snapshot_word = CSR_DATA_W'({
          snapshot_r.a_stale,
          snapshot_r.halted,
          snapshot_r.quiesced,
          snapshot_r.session_valid,
          snapshot_r.open_gaps
        });
      end
    endcase
  end

  always_comb begin
    rd_state_nxt = rd_state_r;
    rresp_nxt = rresp_r;
    rdata_nxt = rdata_r;
    case (rd_state_r)
      RD_IDLE: begin
        if (ar_held_r) begin
          rd_state_nxt = RD_DISPATCH;
        end
      end
      RD_DISPATCH: begin
        if (!rd_access_r.held || init_done) begin
          rd_state_nxt = RD_RESPOND;
          rresp_nxt = RESP_OKAY;
          rdata_nxt = '0;
          case (rd_access_r.region)
            REGION_GLOBAL, REGION_RING, REGION_PORT_COUNTER: rd_state_nxt = RD_REGISTER;
            REGION_RECOVERY: rd_state_nxt = RD_RECOVERY;
            REGION_DESCRIPTOR, REGION_CHANNEL: rd_state_nxt = RD_TABLE;
            REGION_CHANNEL_STATUS: rd_state_nxt = snapshot_hit ? RD_SNAPSHOT : RD_STATUS_SEND;
            REGION_COUNTER: begin
              if (latch_hit) begin
                rdata_nxt = latch_high_r;
              end else begin
                rd_state_nxt = RD_COUNTER_SEND;
              end
            end
            default: rresp_nxt = RESP_SLVERR;
          endcase
        end
      end
      RD_REGISTER: begin
        rd_state_nxt = RD_RESPOND;
        case (rd_access_r.region)
          REGION_GLOBAL: rdata_nxt = global_rdata;
          REGION_RING: rdata_nxt = ring_rdata;
          default: rdata_nxt = port_cnt_rdata;
        endcase
      end
      RD_TABLE: begin
        if (tbl_read_done) begin
          rd_state_nxt = RD_RESPOND;
          rdata_nxt = i_tbl_rdata;
        end
      end
      RD_RECOVERY: begin
        if (rcv_read_done) begin
          rd_state_nxt = RD_RESPOND;
          rdata_nxt = i_rcv_reg_rdata;
        end
      end
      RD_STATUS_SEND: begin
        if (status_event_sent) begin
          rd_state_nxt = RD_STATUS_WAIT;
        end
      end
      RD_STATUS_WAIT: begin
        if (i_status_valid) begin
          rd_state_nxt = RD_SNAPSHOT;
        end
      end
      RD_SNAPSHOT: begin
        rd_state_nxt = RD_RESPOND;
        rdata_nxt = snapshot_word;
      end
      RD_COUNTER_SEND: begin
        if (counter_read_ready) begin
          rd_state_nxt = RD_COUNTER_WAIT;
        end
      end
      RD_COUNTER_WAIT: begin
        if (counter_read_done) begin
          rd_state_nxt = RD_RESPOND;
          rdata_nxt = rd_access_r.word[0] ? counter_read_value[CSR_DATA_W+:CSR_DATA_W] : counter_read_value[CSR_DATA_W-1:0];
        end
      end
      RD_RESPOND: begin
        if (i_csr_rready) begin
          rd_state_nxt = RD_IDLE;
        end
      end
      default: rd_state_nxt = RD_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r <= RD_IDLE;
      rresp_r    <= RESP_OKAY;
      rdata_r    <= '0;
    end else begin
      rd_state_r <= rd_state_nxt;
      rresp_r    <= rresp_nxt;
      rdata_r    <= rdata_nxt;
    end
    if (rd_state_r == RD_IDLE) begin
      rd_access_r <= decode(ar_addr_r);
    end
  end

  // snapshot and latch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_valid_r <= 1'b0;
      latch_valid_r <= 1'b0;
    end else begin
      if ((rd_state_r == RD_STATUS_WAIT) && i_status_valid) begin
        snapshot_valid_r <= 1'b1;
      end
      if ((rd_state_r == RD_DISPATCH) && (rd_access_r.region == REGION_COUNTER) && init_done &&
          latch_hit) begin
        latch_valid_r <= 1'b0;
      end else if ((rd_state_r == RD_COUNTER_WAIT) && counter_read_done && !rd_access_r.word[0]) begin
        latch_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((rd_state_r == RD_STATUS_WAIT) && i_status_valid) begin
      snapshot_r         <= i_status;
      snapshot_channel_r <= rd_access_r.index;
    end
    if ((rd_state_r == RD_COUNTER_WAIT) && counter_read_done && !rd_access_r.word[0]) begin
      latch_channel_r <= rd_access_r.index;
      latch_counter_r <= rd_access_r.word[COUNTER_INDEX_W:1];
      latch_high_r    <= counter_read_value[CSR_DATA_W+:CSR_DATA_W];
    end
  end

  // table port, one request at a time
  assign tbl_read_request = (rd_state_r == RD_TABLE);
  assign tbl_write_request = (wr_state_r == WR_TABLE);
  assign tbl_grant_read = tbl_read_request && (!tbl_write_request || !tbl_last_read_r);
  assign tbl_write_done = (tbl_state_r == TBL_REQUEST) && i_tbl_ready && tbl_write_r;
  assign tbl_read_done = ((tbl_state_r == TBL_READ_WAIT) ||
                          ((tbl_state_r == TBL_REQUEST) && i_tbl_ready && !tbl_write_r)) &&
                         i_tbl_rvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tbl_state_r     <= TBL_IDLE;
      tbl_last_read_r <= 1'b0;
    end else begin
      case (tbl_state_r)
        TBL_IDLE: begin
          if (tbl_read_request || tbl_write_request) begin
            tbl_state_r     <= TBL_REQUEST;
            tbl_last_read_r <= tbl_grant_read;
          end
        end
        TBL_REQUEST: begin
          if (i_tbl_ready) begin
            tbl_state_r <= (tbl_write_r || tbl_read_done) ? TBL_IDLE : TBL_READ_WAIT;
          end
        end
        TBL_READ_WAIT: begin
          if (i_tbl_rvalid) begin
            tbl_state_r <= TBL_IDLE;
          end
        end
        default: tbl_state_r <= TBL_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (tbl_state_r == TBL_IDLE) begin
      if (tbl_grant_read) begin
        tbl_write_r <= 1'b0;
        tbl_desc_r  <= (rd_access_r.region == REGION_DESCRIPTOR);
        tbl_index_r <= rd_access_r.index;
        tbl_word_r  <= rd_access_r.word[TABLE_WORD_W-1:0];
      end else begin
        tbl_write_r <= 1'b1;
        tbl_desc_r  <= (wr_access_r.region == REGION_DESCRIPTOR);
        tbl_index_r <= wr_access_r.index;
        tbl_word_r  <= wr_access_r.word[TABLE_WORD_W-1:0];
      end
      tbl_wdata_r <= w_data_r;
    end
  end

  assign o_tbl_valid = (tbl_state_r == TBL_REQUEST);
  assign o_tbl_write = tbl_write_r;
  assign o_tbl_desc = tbl_desc_r;
  assign o_tbl_index = tbl_index_r;
  assign o_tbl_word = tbl_word_r;
  assign o_tbl_wdata = tbl_wdata_r;

  // recovery port, one request at a time like the table port
  assign rcv_read_request = (rd_state_r == RD_RECOVERY);
  assign rcv_write_request = (wr_state_r == WR_RECOVERY);
  assign rcv_grant_read = rcv_read_request && (!rcv_write_request || !rcv_last_read_r);
  assign rcv_write_done = (rcv_state_r == TBL_REQUEST) && i_rcv_reg_ready && rcv_write_r;
  assign rcv_read_done = ((rcv_state_r == TBL_READ_WAIT) ||
                          ((rcv_state_r == TBL_REQUEST) && i_rcv_reg_ready && !rcv_write_r)) &&
                         i_rcv_reg_rvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rcv_state_r     <= TBL_IDLE;
      rcv_last_read_r <= 1'b0;
    end else begin
      case (rcv_state_r)
        TBL_IDLE: begin
          if (rcv_read_request || rcv_write_request) begin
            rcv_state_r     <= TBL_REQUEST;
            rcv_last_read_r <= rcv_grant_read;
          end
        end
        TBL_REQUEST: begin
          if (i_rcv_reg_ready) begin
            rcv_state_r <= (rcv_write_r || rcv_read_done) ? TBL_IDLE : TBL_READ_WAIT;
          end
        end
        TBL_READ_WAIT: begin
          if (i_rcv_reg_rvalid) begin
            rcv_state_r <= TBL_IDLE;
          end
        end
        default: rcv_state_r <= TBL_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (rcv_state_r == TBL_IDLE) begin
      if (rcv_grant_read) begin
        rcv_write_r <= 1'b0;
        rcv_addr_r  <= RCV_ADDR_W'({ar_addr_r[CSR_ADDR_W-1:2], 2'b00} - BASE_SESSIONS);
      end else begin
        rcv_write_r <= 1'b1;
        rcv_addr_r  <= RCV_ADDR_W'({aw_addr_r[CSR_ADDR_W-1:2], 2'b00} - BASE_SESSIONS);
      end
      rcv_wdata_r <= w_data_r;
    end
  end

  assign o_rcv_reg_valid = (rcv_state_r == TBL_REQUEST);
  assign o_rcv_reg_write = rcv_write_r;
  assign o_rcv_reg_addr = rcv_addr_r;
  assign o_rcv_reg_wdata = rcv_wdata_r;

  // event port, shared by status reads and channel commands
  assign event_status_request = (rd_state_r == RD_STATUS_SEND);
  assign event_grant_status = event_status_request && (!ch_event_valid || !event_last_status_r);
  assign event_sent = event_valid_r && i_event_ready;
  assign status_event_sent = event_sent && event_owner_status_r;
  assign ch_event_sent = event_sent && !event_owner_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r       <= 1'b0;
      event_last_status_r <= 1'b0;
    end else if (!event_valid_r) begin
      if (event_status_request || ch_event_valid) begin
        event_valid_r       <= 1'b1;
        event_last_status_r <= event_grant_status;
      end
    end else if (i_event_ready) begin
      event_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!event_valid_r) begin
      event_owner_status_r <= event_grant_status;
      if (event_grant_status) begin
        event_r         <= '0;
        event_r.kind    <= EVENT_STATUS_READ;
        event_r.channel <= rd_access_r.index;
      end else begin
        event_r <= ch_event;
      end
    end
  end

  assign o_event_valid = event_valid_r;
  assign o_event = event_r;

  // register blocks
  dfh_csr_global u_global (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_write           (global_write),
      .i_write_reg       (wr_access_r.global_reg),
      .i_write_data      (w_data_r),
      .o_write_busy      (global_write_busy),
      .i_read_reg        (rd_access_r.global_reg),
      .i_read_take       (global_read_take),
      .o_read_data       (global_rdata),
      .i_init_done       (init_done),
      .o_lkp_cmd_valid   (o_lkp_cmd_valid),
      .i_lkp_cmd_ready   (i_lkp_cmd_ready),
      .o_lkp_cmd         (o_lkp_cmd),
      .i_lkp_reply_valid (i_lkp_reply_valid),
      .i_lkp_reply       (i_lkp_reply),
      .i_lkp_entries     (i_lkp_entries),
      .o_ch_event_valid  (ch_event_valid),
      .o_ch_event        (ch_event),
      .i_ch_event_sent   (ch_event_sent),
      .i_quiesced_valid  (i_quiesced_valid),
      .i_quiesced_channel(i_quiesced_channel),
      .i_halt_valid      (i_halt_valid),
      .i_halt_channel    (i_halt_channel),
      .i_dma_error       (i_dma_error),
      .o_class_share     (o_class_share),
      .o_irq             (global_irq),
      .o_watermark       (o_watermark),
      .i_free_records    (i_free_records),
      .o_pmu_control     (o_pmu_control),
      .o_pmu_idle        (o_pmu_idle),
      .i_pmu_status      (i_pmu_status)
  );

  assign global_read_take = (rd_state_r == RD_REGISTER) && (rd_access_r.region == REGION_GLOBAL);

  dfh_csr_rings u_rings (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_write       (ring_write),
      .i_write_ring  (wr_access_r.index[RING_W-1:0]),
      .i_write_word  (wr_access_r.word),
      .i_write_data  (w_data_r),
      .i_read_ring   (rd_access_r.index[RING_W-1:0]),
      .i_read_word   (rd_access_r.word),
      .o_read_data   (ring_rdata),
      .o_ring_cfg    (o_ring_cfg),
      .o_ring_irq_ack(o_ring_irq_ack),
      .i_ring_status (i_ring_status)
  );

  dfh_csr_port_cnt u_port_cnt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_inc         (i_port_cnt_inc),
      .i_read_port   (rd_access_r.index[PORT_W-1:0]),
      .i_read_counter(rd_access_r.word),
      .o_read_value  (port_cnt_rdata)
  );

  assign counter_read_valid = (rd_state_r == RD_COUNTER_SEND);

  dfh_csr_chan_cnt u_chan_cnt (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cnt_valid   (i_cnt_valid),
      .i_cnt         (i_cnt),
      .i_read_valid  (counter_read_valid),
      .o_read_ready  (counter_read_ready),
      .i_read_channel(rd_access_r.index),
      .i_read_counter(rd_access_r.word[COUNTER_INDEX_W:1]),
      .o_read_done   (counter_read_done),
      .o_read_value  (counter_read_value),
      .o_walk_done   (walk_done)
  );

  // protection bits are ignored, and reads never need the write-only flag
  assign unused_fields = ^{i_csr_awprot, i_csr_arprot, rd_access_r.read_only, snapshot_r.channel};

  // interrupts
  always_comb begin
    for (int ring = 0; ring < NUM_RINGS; ring++) begin
      o_irq[ring] = i_ring_status[ring].irq;
    end
    o_irq[NUM_RINGS] = global_irq;
  end

`ifndef SYNTHESIS
  property p_bvalid_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_csr_bvalid && !i_csr_bready) |=> o_csr_bvalid && $stable(
        o_csr_bresp
    );
  endproperty
  a_bvalid_held :
  assert property (p_bvalid_held);

  property p_rvalid_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_csr_rvalid && !i_csr_rready) |=> o_csr_rvalid && $stable(
        o_csr_rdata
    ) && $stable(
        o_csr_rresp
    );
  endproperty
  a_rvalid_held :
  assert property (p_rvalid_held);

  property p_tbl_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_tbl_valid && !i_tbl_ready) |=> o_tbl_valid && $stable(
        {o_tbl_write, o_tbl_desc, o_tbl_index, o_tbl_word, o_tbl_wdata}
    );
  endproperty
  a_tbl_request_stable :
  assert property (p_tbl_request_stable);

  property p_event_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_event_valid && !i_event_ready) |=> o_event_valid && $stable(
        o_event
    );
  endproperty
  a_event_stable :
  assert property (p_event_stable);

  property p_no_table_access_before_init;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_valid |-> init_done;
  endproperty
  a_no_table_access_before_init :
  assert property (p_no_table_access_before_init);

  property p_no_stray_table_data;
    @(posedge i_clk) disable iff (!i_rst_n) i_tbl_rvalid |-> (tbl_state_r == TBL_READ_WAIT) || (o_tbl_valid && !o_tbl_write);
  endproperty
  a_no_stray_table_data :
  assert property (p_no_stray_table_data);

  property p_rcv_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rcv_reg_valid && !i_rcv_reg_ready) |=> o_rcv_reg_valid && $stable(
        {o_rcv_reg_write, o_rcv_reg_addr, o_rcv_reg_wdata}
    );
  endproperty
  a_rcv_request_stable :
  assert property (p_rcv_request_stable);

  property p_no_stray_rcv_data;
    @(posedge i_clk) disable iff (!i_rst_n) i_rcv_reg_rvalid |-> (rcv_state_r == TBL_READ_WAIT) || (o_rcv_reg_valid && !o_rcv_reg_write);
  endproperty
  a_no_stray_rcv_data :
  assert property (p_no_stray_rcv_data);
`endif

endmodule
