module dfh_rcv_regs
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    input  logic                  i_reg_valid,
    output logic                  o_reg_ready,
    input  logic                  i_reg_write,
    input  logic [REG_ADDR_W-1:0] i_reg_addr,
    input  logic [          31:0] i_reg_wdata,
    output logic                  o_reg_rvalid,
    output logic [          31:0] o_reg_rdata,

    output session_cfg_t [NUM_SESSIONS-1:0] o_sessions,
    output logic         [NUM_SESSIONS-1:0] o_bucket_restart,

    // template reads of the request builder take the port first
    input  logic                  i_tpl_rd_en,
    input  logic [ SESSION_W-1:0] i_tpl_rd_session,
    output logic [TEMPLATE_W-1:0] o_tpl_data,

    output logic o_busy
);

  localparam int WORD_W = 32;

  // template rows are cleared after reset
  logic init_done_r;
  logic [SESSION_W-1:0] init_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r  <= '0;
    end else if (!init_done_r) begin
      init_row_r <= init_row_r + 1'b1;
      if (init_row_r == SESSION_W'(NUM_SESSIONS - 1)) begin
        init_done_r <= 1'b1;
      end
    end
  end

  // decode
  logic in_sessions;
  logic in_templates;
  logic [SESSION_W-1:0] session_index;
  logic [2:0] session_word;
  logic [SESSION_W-1:0] template_index;
  logic [$clog2(TEMPLATE_WORDS)-1:0] template_word;

  assign in_sessions = (32'(i_reg_addr) < SESSIONS_SPAN);
  assign in_templates = (i_reg_addr >= WINDOW_TEMPLATES) &&
      (32'(i_reg_addr) < 32'(WINDOW_TEMPLATES) + TEMPLATES_SPAN);
  assign session_index = i_reg_addr[5+:SESSION_W];
  assign session_word = i_reg_addr[4:2];
  assign template_index = i_reg_addr[6+:SESSION_W];
  assign template_word = i_reg_addr[5:2];

  // one read in flight, answered two cycles after it is taken
  logic read_stage1_r;
  logic read_template_r;
  logic [WORD_W-1:0] read_session_word_r;
  logic [$clog2(TEMPLATE_WORDS)-1:0] read_template_word_r;
  logic take;

  assign o_reg_ready = init_done_r && !read_stage1_r && !o_reg_rvalid && !i_tpl_rd_en;
  assign take = i_reg_valid && o_reg_ready;

  // session registers
  session_cfg_t [NUM_SESSIONS-1:0] sessions_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sessions_r <= '0;
    end else if (take && i_reg_write && in_sessions) begin
      sessions_r[session_index][WORD_W*session_word+:WORD_W] <=
          i_reg_wdata & SESSION_MASK[session_word];
    end
  end

  // reserved bits are read through the mask as well, so their flops have no loads and are removed
  session_cfg_t [NUM_SESSIONS-1:0] sessions;

  assign sessions   = sessions_r & {NUM_SESSIONS{SESSION_MASK}};
  assign o_sessions = sessions;

  // a write of the token word empties that session's bucket
  localparam logic [2:0] TOKEN_WORD = 3'd5;

  always_comb begin
    o_bucket_restart = '0;
    if (take && i_reg_write && in_sessions && (session_word == TOKEN_WORD)) begin
      o_bucket_restart[session_index] = 1'b1;
    end
  end

  // template ram
  logic tpl_wr_en;
  logic [SESSION_W-1:0] tpl_wr_addr;
  logic [TEMPLATE_W-1:0] tpl_wr_data;
  logic [TEMPLATE_WORDS-1:0] tpl_wr_lanes;
  logic tpl_rd_en;
  logic [SESSION_W-1:0] tpl_rd_addr;
  logic [TEMPLATE_W-1:0] tpl_rd_data;

  always_comb begin
    tpl_wr_en = !init_done_r || (take && i_reg_write && in_templates);
    tpl_wr_addr = init_done_r ? template_index : init_row_r;
    tpl_wr_data = init_done_r ? {TEMPLATE_WORDS{i_reg_wdata}} : '0;
    tpl_wr_lanes = init_done_r ? (TEMPLATE_WORDS'(1) << template_word) : '1;
    tpl_rd_en = i_tpl_rd_en || (take && !i_reg_write && in_templates);
    tpl_rd_addr = i_tpl_rd_en ? i_tpl_rd_session : template_index;
  end

  dfh_ram_1r1w #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH(TEMPLATE_W),
      .LANES(TEMPLATE_WORDS)
  ) u_template_ram (
      .i_clk     (i_clk),
      .i_wr_en   (tpl_wr_en),
      .i_wr_addr (tpl_wr_addr),
      .i_wr_data (tpl_wr_data),
      .i_wr_lanes(tpl_wr_lanes),
      .i_rd_en   (tpl_rd_en),
      .i_rd_addr (tpl_rd_addr),
      .o_rd_data (tpl_rd_data)
  );

  assign o_tpl_data = tpl_rd_data;

  // read answer; offsets outside both blocks read zero
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_stage1_r <= 1'b0;
      o_reg_rvalid  <= 1'b0;
    end else begin
      read_stage1_r <= take && !i_reg_write;
      o_reg_rvalid  <= read_stage1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      read_template_r <= in_templates;
      read_template_word_r <= template_word;
      read_session_word_r <= in_sessions ?
          sessions[session_index][WORD_W*session_word+:WORD_W] : '0;
    end
    if (read_stage1_r) begin
      o_reg_rdata <= read_template_r ? tpl_rd_data[WORD_W*read_template_word_r+:WORD_W] :
          read_session_word_r;
    end
  end

  assign o_init_done = init_done_r;
  assign o_busy = !init_done_r || read_stage1_r || o_reg_rvalid;

`ifndef SYNTHESIS
  property p_no_access_before_init;
    @(posedge i_clk) disable iff (!i_rst_n) !init_done_r |-> !o_reg_ready;
  endproperty
  a_no_access_before_init :
  assert property (p_no_access_before_init);

  // the builder's template read must not meet a register read of the port
  property p_one_template_read;
    @(posedge i_clk) disable iff (!i_rst_n) i_tpl_rd_en |-> !take;
  endproperty
  a_one_template_read :
  assert property (p_one_template_read);

  property p_rvalid_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_reg_rvalid |=> !o_reg_rvalid;
  endproperty
  a_rvalid_pulse :
  assert property (p_rvalid_pulse);
`endif

endmodule
