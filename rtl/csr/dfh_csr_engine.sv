module dfh_csr_engine
  import dfh_pkg::*;
  import dfh_csr_pkg::*;
#(
    localparam int COUNTER_INDEX_W = $clog2(NUM_CHANNEL_COUNTERS)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    // accesses held by the front stage
    input  logic                  i_aw_held,
    input  logic [CSR_ADDR_W-1:0] i_aw_addr,
    input  logic                  i_w_held,
    input  logic [           3:0] i_w_strb,
    input  logic                  i_ar_held,
    input  logic [CSR_ADDR_W-1:0] i_ar_addr,
    input  logic                  i_bready,
    input  logic                  i_rready,
    output logic                  o_bvalid,
    output logic [           1:0] o_bresp,
    output logic                  o_rvalid,
    output logic [CSR_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,

    // decoded accesses for the register blocks
    output access_t o_wr_access,
    output access_t o_rd_access,

    // register blocks
    output logic                  o_global_write,
    input  logic                  i_global_write_busy,
    output logic                  o_global_read_take,
    input  logic [CSR_DATA_W-1:0] i_global_rdata,
    output logic                  o_ring_write,
    input  logic [CSR_DATA_W-1:0] i_ring_rdata,
    input  logic [CSR_DATA_W-1:0] i_port_cnt_rdata,

    // table and recovery bridges
    output logic                  o_tbl_read_request,
    output logic                  o_tbl_write_request,
    input  logic                  i_tbl_write_done,
    input  logic                  i_tbl_read_done,
    input  logic [CSR_DATA_W-1:0] i_tbl_rdata,
    output logic                  o_rcv_read_request,
    output logic                  o_rcv_write_request,
    input  logic                  i_rcv_write_done,
    input  logic                  i_rcv_read_done,
    input  logic [CSR_DATA_W-1:0] i_rcv_rdata,

    // event port, shared by status reads and channel commands
    output logic         o_event_valid,
    input  logic         i_event_ready,
    output seq_event_t   o_event,
    input  logic         i_ch_event_valid,
    input  seq_event_t   i_ch_event,
    output logic         o_ch_event_sent,
    input  logic         i_status_valid,
    input  chan_status_t i_status,

    // channel counters
    output logic                    o_counter_read_valid,
    input  logic                    i_counter_read_ready,
    input  logic                    i_counter_read_done,
    input  logic [2*CSR_DATA_W-1:0] i_counter_read_value,

    output logic o_busy
);

  localparam logic [3:0] FULL_STROBE = 4'hF;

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

  // write engine
  wr_state_e                          wr_state_r;
  wr_state_e                          wr_state_nxt;
  access_t                            wr_access_r;
  logic         [                1:0] bresp_r;
  logic         [                1:0] bresp_nxt;

  // read engine
  rd_state_e                          rd_state_r;
  rd_state_e                          rd_state_nxt;
  access_t                            rd_access_r;
  logic         [                1:0] rresp_r;
  logic         [                1:0] rresp_nxt;
  logic         [     CSR_DATA_W-1:0] rdata_r;
  logic         [     CSR_DATA_W-1:0] rdata_nxt;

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

  // event port
  logic                               event_valid_r;
  logic                               event_owner_status_r;
  seq_event_t                         event_r;
  logic                               event_last_status_r;
  logic                               event_status_request;
  logic                               event_grant_status;
  logic                               event_sent;
  logic                               status_event_sent;

  logic                               unused_fields;

  assign o_bvalid = i_rst_n && (wr_state_r == WR_RESPOND);
  assign o_bresp = bresp_r;
  assign o_rvalid = i_rst_n && (rd_state_r == RD_RESPOND);
  assign o_rdata = rdata_r;
  assign o_rresp = rresp_r;
  assign o_wr_access = wr_access_r;
  assign o_rd_access = rd_access_r;

  // write engine
  always_comb begin
    wr_state_nxt = wr_state_r;
    bresp_nxt = bresp_r;
    o_global_write = 1'b0;
    o_ring_write = 1'b0;
    case (wr_state_r)
      WR_IDLE: begin
        if (i_aw_held && i_w_held) begin
          wr_state_nxt = WR_DISPATCH;
        end
      end
      WR_DISPATCH: begin
        if (!wr_access_r.held || i_init_done) begin
          wr_state_nxt = WR_RESPOND;
          bresp_nxt = RESP_OKAY;
          if ((wr_access_r.region == REGION_UNMAPPED) || wr_access_r.read_only ||
              (i_w_strb != FULL_STROBE)) begin
            bresp_nxt = RESP_SLVERR;
          end else begin
            case (wr_access_r.region)
              REGION_GLOBAL: begin
                o_global_write = 1'b1;
                if (i_global_write_busy) begin
                  bresp_nxt = RESP_SLVERR;
                end
              end
              REGION_RING: o_ring_write = 1'b1;
              REGION_DESCRIPTOR, REGION_CHANNEL: wr_state_nxt = WR_TABLE;
              REGION_RECOVERY: wr_state_nxt = WR_RECOVERY;
              default: ;
            endcase
          end
        end
      end
      WR_TABLE: begin
        if (i_tbl_write_done) begin
          wr_state_nxt = WR_RESPOND;
        end
      end
      WR_RECOVERY: begin
        if (i_rcv_write_done) begin
          wr_state_nxt = WR_RESPOND;
        end
      end
      WR_RESPOND: begin
        if (i_bready) begin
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
      wr_access_r <= decode(i_aw_addr);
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
        if (i_ar_held) begin
          rd_state_nxt = RD_DISPATCH;
        end
      end
      RD_DISPATCH: begin
        if (!rd_access_r.held || i_init_done) begin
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
          REGION_GLOBAL: rdata_nxt = i_global_rdata;
          REGION_RING: rdata_nxt = i_ring_rdata;
          default: rdata_nxt = i_port_cnt_rdata;
        endcase
      end
      RD_TABLE: begin
        if (i_tbl_read_done) begin
          rd_state_nxt = RD_RESPOND;
          rdata_nxt = i_tbl_rdata;
        end
      end
      RD_RECOVERY: begin
        if (i_rcv_read_done) begin
          rd_state_nxt = RD_RESPOND;
          rdata_nxt = i_rcv_rdata;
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
        if (i_counter_read_ready) begin
          rd_state_nxt = RD_COUNTER_WAIT;
        end
      end
      RD_COUNTER_WAIT: begin
        if (i_counter_read_done) begin
          rd_state_nxt = RD_RESPOND;
          rdata_nxt = rd_access_r.word[0] ? i_counter_read_value[CSR_DATA_W+:CSR_DATA_W] :
              i_counter_read_value[CSR_DATA_W-1:0];
        end
      end
      RD_RESPOND: begin
        if (i_rready) begin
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
      rd_access_r <= decode(i_ar_addr);
    end
  end

  assign o_global_read_take = (rd_state_r == RD_REGISTER) && (rd_access_r.region == REGION_GLOBAL);
  assign o_counter_read_valid = (rd_state_r == RD_COUNTER_SEND);
  assign o_tbl_read_request = (rd_state_r == RD_TABLE);
  assign o_tbl_write_request = (wr_state_r == WR_TABLE);
  assign o_rcv_read_request = (rd_state_r == RD_RECOVERY);
  assign o_rcv_write_request = (wr_state_r == WR_RECOVERY);

  // snapshot and latch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snapshot_valid_r <= 1'b0;
      latch_valid_r <= 1'b0;
    end else begin
      if ((rd_state_r == RD_STATUS_WAIT) && i_status_valid) begin
        snapshot_valid_r <= 1'b1;
      end
      if ((rd_state_r == RD_DISPATCH) && (rd_access_r.region == REGION_COUNTER) && i_init_done &&
          latch_hit) begin
        latch_valid_r <= 1'b0;
      end else if ((rd_state_r == RD_COUNTER_WAIT) && i_counter_read_done && !rd_access_r.word[0]) begin
        latch_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if ((rd_state_r == RD_STATUS_WAIT) && i_status_valid) begin
      snapshot_r         <= i_status;
      snapshot_channel_r <= rd_access_r.index;
    end
    if ((rd_state_r == RD_COUNTER_WAIT) && i_counter_read_done && !rd_access_r.word[0]) begin
      latch_channel_r <= rd_access_r.index;
      latch_counter_r <= rd_access_r.word[COUNTER_INDEX_W:1];
      latch_high_r    <= i_counter_read_value[CSR_DATA_W+:CSR_DATA_W];
    end
  end

  // event port
  assign event_status_request = (rd_state_r == RD_STATUS_SEND);
  assign event_grant_status = event_status_request && (!i_ch_event_valid || !event_last_status_r);
  assign event_sent = event_valid_r && i_event_ready;
  assign status_event_sent = event_sent && event_owner_status_r;
  assign o_ch_event_sent = event_sent && !event_owner_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r       <= 1'b0;
      event_last_status_r <= 1'b0;
    end else if (!event_valid_r) begin
      if (event_status_request || i_ch_event_valid) begin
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
        event_r <= i_ch_event;
      end
    end
  end

  assign o_event_valid = event_valid_r;
  assign o_event = event_r;

  assign o_busy = (wr_state_r != WR_IDLE) || (rd_state_r != RD_IDLE) || event_valid_r;

  // reads never need the write-only flag
  assign unused_fields = ^{rd_access_r.read_only, snapshot_r.channel};

`ifndef SYNTHESIS
  property p_bvalid_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_bvalid && !i_bready) |=> o_bvalid && $stable(
        o_bresp
    );
  endproperty
  a_bvalid_held :
  assert property (p_bvalid_held);

  property p_rvalid_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rvalid && !i_rready) |=> o_rvalid && $stable(
        o_rdata
    ) && $stable(
        o_rresp
    );
  endproperty
  a_rvalid_held :
  assert property (p_rvalid_held);

  property p_event_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_event_valid && !i_event_ready) |=> o_event_valid && $stable(
        o_event
    );
  endproperty
  a_event_stable :
  assert property (p_event_stable);

  // the engines run only inside an access that the front stage holds
  property p_write_inside_access;
    @(posedge i_clk) disable iff (!i_rst_n) (wr_state_r != WR_IDLE) |-> i_aw_held && i_w_held;
  endproperty
  a_write_inside_access :
  assert property (p_write_inside_access);

  property p_read_inside_access;
    @(posedge i_clk) disable iff (!i_rst_n) (rd_state_r != RD_IDLE) |-> i_ar_held;
  endproperty
  a_read_inside_access :
  assert property (p_read_inside_access);
`endif

endmodule
