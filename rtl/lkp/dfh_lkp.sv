module dfh_lkp
  import dfh_pkg::*;
  import dfh_lkp_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // summaries from the ports
    input  logic         [NUM_PORTS-1:0] i_sum_valid,
    output logic         [NUM_PORTS-1:0] o_sum_ready,
    input  pkt_summary_t [NUM_PORTS-1:0] i_sum,

    // downstream delivery-order queues are nearly full, issue no packet
    input logic i_stall,

    // one result per issued summary, at most 7 in every 8 cycles
    output logic        o_res_valid,
    output lkp_result_t o_res,

    // insert and delete engine
    input  logic              i_cmd_valid,
    output logic              o_cmd_ready,
    input  lkp_cmd_t          i_cmd,
    output logic              o_reply_valid,
    output lkp_reply_t        o_reply,
    output logic       [11:0] o_entries
);

  localparam int SLOT_W = 3;
  localparam logic [SLOT_W-1:0] FREE_SLOT = '1;

  typedef struct packed {
    logic              ready;
    logic [PORT_W-1:0] port;
    pkt_summary_t      summary;
  } issued_t;

  // initialization walk
  logic init_done_r, init_done_nxt;
  logic [LKP_BUCKET_W-1:0] init_bucket_r, init_bucket_nxt;

  always_comb begin
    init_done_nxt   = init_done_r;
    init_bucket_nxt = init_bucket_r;
    if (!init_done_r) begin
      init_bucket_nxt = init_bucket_r + 1'b1;
      if (init_bucket_r == LKP_BUCKET_W'(LKP_BUCKETS - 1)) begin
        init_done_nxt = 1'b1;
      end
    end
  end

  // issue slots, the last of every eight is left free, and none before reset has ended
  logic running_r;
  logic [SLOT_W-1:0] slot_r;
  logic issue_open;
  assign issue_open = running_r && (slot_r != FREE_SLOT) && !i_stall;

  // round-robin port arbiter
  logic [PORT_W-1:0] last_port_r, last_port_nxt;
  logic [NUM_PORTS-1:0] grant;
  logic [PORT_W-1:0] grant_port;
  logic issue;

  always_comb begin
    grant = '0;
    grant_port = '0;
    for (int offset = NUM_PORTS; offset >= 1; offset--) begin
      if (i_sum_valid[PORT_W'(32'(last_port_r)+offset)]) begin
        grant = '0;
        grant[PORT_W'(32'(last_port_r)+offset)] = 1'b1;
        grant_port = PORT_W'(32'(last_port_r) + offset);
      end
    end
    issue = issue_open && (i_sum_valid != '0);
    o_sum_ready = issue ? grant : '0;
    last_port_nxt = issue ? grant_port : last_port_r;
  end

  // lookup pipeline, hash in two halves, then the ways and the stash, then the compare
  logic issue_valid_r;
  issued_t issue_r;
  logic mix_valid_r;
  issued_t mix_r;
  logic [LKP_WAYS-1:0][LKP_MIX_W-1:0] mix_word_r;
  logic read_valid_r;
  issued_t read_r;
  logic stash_hit_r;
  lkp_value_t stash_value_r;

  lkp_key_t issue_key;
  lkp_key_t mix_key;
  lkp_key_t read_key;
  assign issue_key = '{
          src_ip: issue_r.summary.src_ip,
          dst_ip: issue_r.summary.dst_ip,
          dst_port: issue_r.summary.dst_port,
          port: issue_r.port
      };
  assign mix_key = '{
          src_ip: mix_r.summary.src_ip,
          dst_ip: mix_r.summary.dst_ip,
          dst_port: mix_r.summary.dst_port,
          port: mix_r.port
      };
  assign read_key = '{
          src_ip: read_r.summary.src_ip,
          dst_ip: read_r.summary.dst_ip,
          dst_port: read_r.summary.dst_port,
          port: read_r.port
      };

  logic [LKP_WAYS-1:0][LKP_BUCKET_W-1:0] lookup_bucket;
  always_comb begin
    for (int way = 0; way < LKP_WAYS; way++) begin
      lookup_bucket[way] = lkp_bucket(way[0], mix_word_r[way]);
    end
  end

  // stash compare in the cycle the ways are read
  lkp_entry_t [LKP_STASH-1:0] stash;
  logic stash_hit;
  lkp_value_t stash_value;
  always_comb begin
    stash_hit   = 1'b0;
    stash_value = '0;
    for (int index = 0; index < LKP_STASH; index++) begin
      if (stash[index].valid && (stash[index].key == mix_key)) begin
        stash_hit   = 1'b1;
        stash_value = stash[index].value;
      end
    end
  end

  // way rams
  logic [LKP_WAYS-1:0] engine_rd_en;
  logic [LKP_WAYS-1:0][LKP_BUCKET_W-1:0] engine_rd_bucket;
  logic [LKP_WAYS-1:0] engine_wr_en;
  logic [LKP_BUCKET_W-1:0] engine_wr_bucket;
  logic engine_wr_slot;
  lkp_entry_t engine_wr_entry;
  logic [LKP_WAYS-1:0][LKP_ROW_W-1:0] rd_row;

  for (genvar way = 0; way < LKP_WAYS; way++) begin : g_way
    logic                    wr_en;
    logic [LKP_BUCKET_W-1:0] wr_addr;
    logic [   LKP_ROW_W-1:0] wr_data;
    logic [   LKP_SLOTS-1:0] wr_lanes;
    logic                    rd_en;
    logic [LKP_BUCKET_W-1:0] rd_addr;

    always_comb begin
      if (!init_done_r) begin
        wr_en = 1'b1;
        wr_addr = init_bucket_r;
        wr_data = '0;
        wr_lanes = '1;
      end else begin
        wr_en = engine_wr_en[way];
        wr_addr = engine_wr_bucket;
        wr_data = {LKP_SLOTS{engine_wr_entry}};
        wr_lanes = LKP_SLOTS'(1) << engine_wr_slot;
      end
      rd_en   = mix_valid_r || engine_rd_en[way];
      rd_addr = mix_valid_r ? lookup_bucket[way] : engine_rd_bucket[way];
    end

    dfh_ram_1r1w #(
        .DEPTH(LKP_BUCKETS),
        .WIDTH(LKP_ROW_W),
        .LANES(LKP_SLOTS)
    ) u_ram (
        .i_clk     (i_clk),
        .i_wr_en   (wr_en),
        .i_wr_addr (wr_addr),
        .i_wr_data (wr_data),
        .i_wr_lanes(wr_lanes),
        .i_rd_en   (rd_en),
        .i_rd_addr (rd_addr),
        .o_rd_data (rd_row[way])
    );
  end

  // compare and select
  lkp_result_t result;
  always_comb begin
    logic hit;
    lkp_entry_t entry;
    hit = stash_hit_r;
    result.value = stash_hit_r ? stash_value_r : '0;
    for (int way = 0; way < LKP_WAYS; way++) begin
      for (int slot = 0; slot < LKP_SLOTS; slot++) begin
        entry = rd_row[way][slot*LKP_ENTRY_W+:LKP_ENTRY_W];
        if (entry.valid && (entry.key == read_key)) begin
          hit = 1'b1;
          result.value = entry.value;
        end
      end
    end
    result.hit = hit && read_r.ready;
    result.port = read_r.port;
    result.summary = read_r.summary;
  end

  // engine
  dfh_lkp_engine u_engine (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_init_done  (init_done_r),
      .i_ram_free   (!mix_valid_r),
      .i_cmd_valid  (i_cmd_valid),
      .o_cmd_ready  (o_cmd_ready),
      .i_cmd        (i_cmd),
      .o_reply_valid(o_reply_valid),
      .o_reply      (o_reply),
      .o_entries    (o_entries),
      .o_rd_en      (engine_rd_en),
      .o_rd_bucket  (engine_rd_bucket),
      .i_rd_row     (rd_row),
      .o_wr_en      (engine_wr_en),
      .o_wr_bucket  (engine_wr_bucket),
      .o_wr_slot    (engine_wr_slot),
      .o_wr_entry   (engine_wr_entry),
      .o_stash      (stash)
  );

  // control state
  logic res_valid_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_bucket_r <= '0;
      running_r <= 1'b0;
      slot_r <= '0;
      last_port_r <= '0;
      issue_valid_r <= 1'b0;
      mix_valid_r <= 1'b0;
      read_valid_r <= 1'b0;
      res_valid_r <= 1'b0;
    end else begin
      init_done_r <= init_done_nxt;
      init_bucket_r <= init_bucket_nxt;
      running_r <= 1'b1;
      slot_r <= slot_r + 1'b1;
      last_port_r <= last_port_nxt;
      issue_valid_r <= issue;
      mix_valid_r <= issue_valid_r;
      read_valid_r <= mix_valid_r;
      res_valid_r <= read_valid_r;
    end
  end

  // datapath
  lkp_result_t res_r;
  always_ff @(posedge i_clk) begin
    if (issue) begin
      issue_r <= '{ready: init_done_r, port: grant_port, summary: i_sum[grant_port]};
    end
    if (issue_valid_r) begin
      for (int way = 0; way < LKP_WAYS; way++) begin
        mix_word_r[way] <= lkp_mix(way[0], issue_key);
      end
      mix_r <= issue_r;
    end
    if (mix_valid_r) begin
      read_r <= mix_r;
      stash_hit_r <= stash_hit;
      stash_value_r <= stash_value;
    end
    if (read_valid_r) begin
      res_r <= result;
    end
  end

  assign o_init_done = init_done_r;
  assign o_res_valid = res_valid_r;
  assign o_res = res_r;

`ifndef SYNTHESIS
  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_sum_ready
    );
  endproperty
  a_grant_onehot :
  assert property (p_grant_onehot);

  property p_grant_valid;
    @(posedge i_clk) disable iff (!i_rst_n) (o_sum_ready & ~i_sum_valid) == '0;
  endproperty
  a_grant_valid :
  assert property (p_grant_valid);

  property p_free_slot;
    @(posedge i_clk) disable iff (!i_rst_n) ((slot_r == FREE_SLOT) || i_stall) |-> (o_sum_ready == '0);
  endproperty
  a_free_slot :
  assert property (p_free_slot);

  property p_fixed_latency;
    @(posedge i_clk) disable iff (!i_rst_n) issue |-> ##4 o_res_valid;
  endproperty
  a_fixed_latency :
  assert property (p_fixed_latency);

  property p_no_hit_before_init;
    @(posedge i_clk) disable iff (!i_rst_n) (o_res_valid && !$past(
        init_done_r, 4
    )) |-> !o_res.hit;
  endproperty
  a_no_hit_before_init :
  assert property (p_no_hit_before_init);
`endif

endmodule
