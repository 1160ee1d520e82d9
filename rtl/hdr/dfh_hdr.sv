module dfh_hdr
  import dfh_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // lookup results
    input logic        i_res_valid,
    input lkp_result_t i_res,

    // events, taken in cycles without a lookup result
    input  logic       i_event_valid,
    output logic       o_event_ready,
    input  seq_event_t i_event,

    // timer and request events of the recovery engine, sharing the free slots fairly
    input  logic       i_rcv_event_valid,
    output logic       o_rcv_event_ready,
    input  seq_event_t i_rcv_event,

    // downstream delivery-order queues are nearly full, take no event
    input logic i_stall,

    // to the channel pipeline
    output logic     o_pkt_valid,
    output seq_pkt_t o_pkt,

    // table access, channel table (i_tbl_desc low) or descriptor table
    input  logic                 i_tbl_valid,
    output logic                 o_tbl_ready,
    input  logic                 i_tbl_write,
    input  logic                 i_tbl_desc,
    input  logic [CHANNEL_W-1:0] i_tbl_index,
    input  logic [          2:0] i_tbl_word,
    input  logic [         31:0] i_tbl_wdata,
    output logic                 o_tbl_rvalid,
    output logic [         31:0] o_tbl_rdata
);

  localparam int TABLE_W = 32 * CHAN_CFG_WORDS;
  localparam int WORD_W = 32;

  // packet or event in flight, before its configuration is known
  typedef struct packed {
    event_kind_e          kind;
    logic [GAP_REC_W-1:0] gap_record;
    logic [31:0]          event_arg;
    logic                 hit;
    logic [PORT_W-1:0]    port;
    logic [TAG_W-1:0]     tag;
    logic [CHANNEL_W-1:0] channel;
    line_e                line;
    logic [TIME_W-1:0]    timestamp;
    logic [LEN_W-1:0]     payload_len;
  } item_t;

  // initialization walk over both tables
  logic init_done_r, init_done_nxt;
  logic [CHANNEL_W-1:0] init_index_r, init_index_nxt;

  always_comb begin
    init_done_nxt  = init_done_r;
    init_index_nxt = init_index_r;
    if (!init_done_r) begin
      init_index_nxt = init_index_r + 1'b1;
      if (init_index_r == CHANNEL_W'(NUM_CHANNELS - 1)) begin
        init_done_nxt = 1'b1;
      end
    end
  end

  // lookup results come first, then table reads, then events
  logic read_pending_r, read_pending_nxt;
  logic table_take;
  logic table_read_take;
  logic event_take;
  logic event_slot;
  logic reg_event_take;
  logic rcv_event_take;
  logic last_reg_r;
  seq_event_t slot_event;

  assign o_tbl_ready = init_done_r && !read_pending_r && !i_res_valid;
  assign table_take = i_tbl_valid && o_tbl_ready;
  assign table_read_take = table_take && !i_tbl_write;
  assign event_slot = init_done_r && !i_res_valid && !i_stall && !table_read_take;

  // round robin between the two event sources when both wait
  assign o_event_ready = event_slot && (!i_rcv_event_valid || !last_reg_r);
  assign o_rcv_event_ready = event_slot && (!i_event_valid || last_reg_r);
  assign reg_event_take = i_event_valid && o_event_ready;
  assign rcv_event_take = i_rcv_event_valid && o_rcv_event_ready;
  assign event_take = reg_event_take || rcv_event_take;
  assign slot_event = rcv_event_take ? i_rcv_event : i_event;

  // stage 0, channel table read
  item_t item;
  logic [WINDOW_W-1:0] window;
  always_comb begin
    item   = '0;
    window = '0;
    if (i_res_valid) begin
      item.kind = EVENT_NONE;
      item.hit = i_res.hit;
      item.port = i_res.port;
      item.tag = i_res.summary.tag;
      item.channel = i_res.value.channel;
      item.line = i_res.value.line;
      item.timestamp = i_res.summary.timestamp;
      item.payload_len = i_res.summary.payload_len;
      window = i_res.summary.window;
    end else begin
      item.kind = slot_event.kind;
      item.gap_record = slot_event.gap_record;
      item.event_arg = slot_event.arg;
      item.hit = 1'b1;
      item.channel = slot_event.channel;
      item.line = LINE_A;
    end
  end

  // table reads from the csr, the descriptor one a cycle later when its port is free
  logic [DESC_W-1:0] read_desc_index_r;
  logic [2:0] read_word_r;
  logic desc_issue_r;
  logic chan_answer_r;
  logic desc_answer_r;

  logic chan_rd_en;
  logic [CHANNEL_W-1:0] chan_rd_addr;
  logic [TABLE_W-1:0] chan_rd_data;
  logic chan_wr_en;
  logic [CHANNEL_W-1:0] chan_wr_addr;
  logic [TABLE_W-1:0] table_wr_data;
  logic [CHAN_CFG_WORDS-1:0] table_wr_lanes;

  logic desc_rd_en;
  logic [DESC_W-1:0] desc_rd_addr;
  logic [TABLE_W-1:0] desc_rd_data;
  logic desc_wr_en;
  logic [DESC_W-1:0] desc_wr_addr;

  // stage 1 registers
  logic s1_valid_r;
  item_t s1_r;
  logic [WINDOW_W-1:0] s1_window_r;

  chan_cfg_t s1_cfg;
  logic [DESC_W-1:0] s1_desc_index;
  always_comb begin
    s1_cfg = chan_cfg_t'(chan_rd_data);
    case (s1_r.line)
      LINE_RETRANS: s1_desc_index = s1_cfg.reply_desc;
      LINE_SNAPSHOT: s1_desc_index = s1_cfg.snapshot_desc;
      default: s1_desc_index = s1_cfg.live_desc;
    endcase
  end

  always_comb begin
    chan_rd_en = i_res_valid || event_take || (table_read_take && !i_tbl_desc);
    chan_rd_addr = (i_res_valid || event_take) ? item.channel : i_tbl_index;
    desc_rd_en = s1_valid_r || desc_issue_r;
    desc_rd_addr = desc_issue_r ? read_desc_index_r : s1_desc_index;

    table_wr_data = {CHAN_CFG_WORDS{i_tbl_wdata}} &
        (i_tbl_desc ? TABLE_W'(DESC_CFG_FIELDS) : TABLE_W'(CHAN_CFG_FIELDS));
    table_wr_lanes = CHAN_CFG_WORDS'(1) << i_tbl_word;
    chan_wr_en = !init_done_r || (table_take && i_tbl_write && !i_tbl_desc);
    chan_wr_addr = init_done_r ? i_tbl_index : init_index_r;
    desc_wr_en = !init_done_r ? (init_index_r < CHANNEL_W'(NUM_DESCRIPTORS)) :
        (table_take && i_tbl_write && i_tbl_desc);
    desc_wr_addr = init_done_r ? i_tbl_index[DESC_W-1:0] : init_index_r[DESC_W-1:0];
    if (!init_done_r) begin
      table_wr_data  = '0;
      table_wr_lanes = '1;
    end
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(TABLE_W),
      .LANES(CHAN_CFG_WORDS)
  ) u_chan_ram (
      .i_clk     (i_clk),
      .i_wr_en   (chan_wr_en),
      .i_wr_addr (chan_wr_addr),
      .i_wr_data (table_wr_data),
      .i_wr_lanes(table_wr_lanes),
      .i_rd_en   (chan_rd_en),
      .i_rd_addr (chan_rd_addr),
      .o_rd_data (chan_rd_data)
  );

  dfh_ram_1r1w #(
      .DEPTH(NUM_DESCRIPTORS),
      .WIDTH(TABLE_W),
      .LANES(DESC_CFG_WORDS)
  ) u_desc_ram (
      .i_clk     (i_clk),
      .i_wr_en   (desc_wr_en),
      .i_wr_addr (desc_wr_addr),
      .i_wr_data (table_wr_data),
      .i_wr_lanes(table_wr_lanes),
      .i_rd_en   (desc_rd_en),
      .i_rd_addr (desc_rd_addr),
      .o_rd_data (desc_rd_data)
  );

  // one table read outstanding until its word is captured
  always_comb begin
    read_pending_nxt = read_pending_r;
    if (table_read_take) begin
      read_pending_nxt = 1'b1;
    end else if (chan_answer_r || desc_answer_r) begin
      read_pending_nxt = 1'b0;
    end
  end

  // stage 2 reads the descriptor, the extractor adds two more
  logic s2_valid_r;
  item_t s2_r;
  logic [WINDOW_W-1:0] s2_window_r;
  chan_cfg_t s2_cfg_r;
  logic s3_valid_r;
  item_t s3_r;
  chan_cfg_t s3_cfg_r;
  logic s4_valid_r;
  item_t s4_r;
  chan_cfg_t s4_cfg_r;

  logic [SEQ_W-1:0] seq;
  logic seq_64;
  logic [COUNT_W-1:0] count;
  logic heartbeat;
  logic [SESSION_ID_W-1:0] session_id;
  logic [SEQ_W-1:0] last_applied;
  logic snap_begin;
  logic snap_end;
  logic malformed;
  framing_t framing;

  dfh_hdr_extract u_extract (
      .i_clk         (i_clk),
      .i_valid       (s2_valid_r),
      .i_late_valid  (s3_valid_r),
      .i_window      (s2_window_r),
      .i_payload_len (s2_r.payload_len),
      .i_line        (s2_r.line),
      .i_desc        (desc_cfg_t'(desc_rd_data)),
      .o_seq         (seq),
      .o_seq_64      (seq_64),
      .o_count       (count),
      .o_heartbeat   (heartbeat),
      .o_session_id  (session_id),
      .o_last_applied(last_applied),
      .o_snap_begin  (snap_begin),
      .o_snap_end    (snap_end),
      .o_malformed   (malformed),
      .o_framing     (framing)
  );

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_index_r <= '0;
      read_pending_r <= 1'b0;
      last_reg_r <= 1'b0;
      desc_issue_r <= 1'b0;
      chan_answer_r <= 1'b0;
      desc_answer_r <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
      s4_valid_r <= 1'b0;
      o_tbl_rvalid <= 1'b0;
    end else begin
      init_done_r <= init_done_nxt;
      init_index_r <= init_index_nxt;
      read_pending_r <= read_pending_nxt;
      if (event_take) begin
        last_reg_r <= reg_event_take;
      end
      desc_issue_r <= table_read_take && i_tbl_desc;
      chan_answer_r <= table_read_take && !i_tbl_desc;
      desc_answer_r <= desc_issue_r;
      s1_valid_r <= i_res_valid || event_take;
      s2_valid_r <= s1_valid_r;
      s3_valid_r <= s2_valid_r;
      s4_valid_r <= s3_valid_r;
      o_tbl_rvalid <= chan_answer_r || desc_answer_r;
    end
  end

  // datapath
  always_ff @(posedge i_clk) begin
    if (table_read_take) begin
      read_desc_index_r <= i_tbl_index[DESC_W-1:0];
      read_word_r <= i_tbl_word;
    end
    if (chan_answer_r) begin
      o_tbl_rdata <= chan_rd_data[WORD_W*read_word_r+:WORD_W];
    end else if (desc_answer_r) begin
      o_tbl_rdata <= desc_rd_data[WORD_W*read_word_r+:WORD_W];
    end
    if (i_res_valid || event_take) begin
      s1_r <= item;
      s1_window_r <= window;
    end
    if (s1_valid_r) begin
      s2_r <= s1_r;
      s2_window_r <= s1_window_r;
      s2_cfg_r <= s1_cfg;
    end
    if (s2_valid_r) begin
      s3_r <= s2_r;
      s3_cfg_r <= s2_cfg_r;
    end
    if (s3_valid_r) begin
      s4_r <= s3_r;
      s4_cfg_r <= s3_cfg_r;
    end
  end

  // output record
  always_comb begin
    logic is_packet;
    is_packet = (s4_r.kind == EVENT_NONE);
    o_pkt = '{
        kind: s4_r.kind,
        gap_record: s4_r.gap_record,
        event_arg: s4_r.event_arg,
        hit: s4_r.hit,
        malformed: is_packet && malformed,
        port: s4_r.port,
        tag: s4_r.tag,
        channel: s4_r.channel,
        line: s4_r.line,
        seq: seq,
        seq_64: seq_64,
        count: count,
        heartbeat: is_packet && heartbeat,
        session_id: session_id,
        last_applied: last_applied,
        snap_begin: snap_begin,
        snap_end: snap_end,
        timestamp: s4_r.timestamp,
        payload_len: s4_r.payload_len,
        framing: framing,
        cfg: s4_cfg_r
    };
  end

  assign o_pkt_valid = s4_valid_r;
  assign o_init_done = init_done_r;

`ifndef SYNTHESIS
  property p_event_slot;
    @(posedge i_clk) disable iff (!i_rst_n) event_take |-> (!i_res_valid && !i_stall);
  endproperty
  a_event_slot :
  assert property (p_event_slot);

  property p_fixed_latency;
    @(posedge i_clk) disable iff (!i_rst_n) (i_res_valid || event_take) |-> ##4 o_pkt_valid;
  endproperty
  a_fixed_latency :
  assert property (p_fixed_latency);

  property p_one_read;
    @(posedge i_clk) disable iff (!i_rst_n) table_read_take |-> !read_pending_r;
  endproperty
  a_one_read :
  assert property (p_one_read);

  // a table read of the descriptors takes the port one cycle late, when no packet wants it
  property p_desc_port;
    @(posedge i_clk) disable iff (!i_rst_n) desc_issue_r |-> !s1_valid_r;
  endproperty
  a_desc_port :
  assert property (p_desc_port);

  property p_nothing_before_init;
    @(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> (!o_tbl_ready && !o_event_ready &&
                                                               !o_rcv_event_ready);
  endproperty
  a_nothing_before_init :
  assert property (p_nothing_before_init);

  // reserved bits never reach a table read
  function automatic logic [WORD_W-1:0] field_bits(logic desc, logic [2:0] word);
    logic [TABLE_W-1:0] fields;
    fields = desc ? TABLE_W'(DESC_CFG_FIELDS) : TABLE_W'(CHAN_CFG_FIELDS);
    return fields[WORD_W*word+:WORD_W];
  endfunction

  property p_reserved_zero;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_rvalid |-> ((o_tbl_rdata & ~field_bits(
        $past(desc_answer_r), read_word_r
    )) == '0);
  endproperty
  a_reserved_zero :
  assert property (p_reserved_zero);

  property p_one_event;
    @(posedge i_clk) disable iff (!i_rst_n) !(reg_event_take && rcv_event_take);
  endproperty
  a_one_event :
  assert property (p_one_event);

  // with both sources waiting, the one not served last takes the slot
  property p_event_fair;
    @(posedge i_clk) disable iff (!i_rst_n) (event_slot && i_event_valid && i_rcv_event_valid) |->
        (rcv_event_take == last_reg_r);
  endproperty
  a_event_fair :
  assert property (p_event_fair);
`endif

endmodule
