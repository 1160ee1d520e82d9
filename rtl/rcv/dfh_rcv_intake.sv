module dfh_rcv_intake
  import dfh_pkg::*;
  import dfh_rcv_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [TICK_W-1:0] i_now_us,

    input logic        [GAP_UPDATES-1:0] i_upd_valid,
    input gap_update_t [GAP_UPDATES-1:0] i_upd,

    // the entry read in this cycle, which leaves in the next, unless the wheel holds the slot
    input  logic                 i_hold,
    output logic                 o_read,
    output logic                 o_read_timer,
    output logic [GAP_REC_W-1:0] o_read_record,

    output logic       o_valid,
    output upd_entry_t o_entry,

    // toward the issue stall of the channel pipeline
    output logic o_stall,

    output logic o_busy
);

  localparam int BANKS = GAP_UPDATES;
  localparam int BANK_BITS = $clog2(BANKS);
  localparam int BANK_DEPTH = UPDATE_DEPTH / BANKS;
  localparam int ROW_BITS = $clog2(BANK_DEPTH);
  localparam int PTR_W = $clog2(UPDATE_DEPTH);
  localparam int FILL_W = PTR_W + 1;
  localparam int IN_COUNT_W = $clog2(GAP_UPDATES + 1);

  typedef struct packed {
    logic                 timer;
    logic [GAP_REC_W-1:0] record;
  } side_t;

  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [FILL_W-1:0] count_r;
  logic [IN_COUNT_W-1:0] in_count;
  logic [GAP_UPDATES-1:0][BANK_BITS-1:0] rank;
  logic [IN_COUNT_W-1:0] arrived;
  logic [GAP_UPDATES-1:0] arrived_valid_r;
  gap_update_t [GAP_UPDATES-1:0] arrived_r;
  logic [TICK_W-1:0] arrived_now_r;
  logic read;
  logic [BANK_BITS-1:0] read_bank_r;
  logic valid_r;
  logic stall_r;

  // keep only the fields the engine uses, with the deadlines taken now
  function automatic upd_entry_t compact(input gap_update_t update, input logic [TICK_W-1:0] now);
    upd_entry_t entry;
    logic [TICK_W-1:0] bound_delay;
    logic [TICK_W-1:0] wait_delay;
    bound_delay = (TICK_W'(update.cfg.gap_bound_us) > MAX_DELAY_US) ? MAX_DELAY_US :
        TICK_W'(update.cfg.gap_bound_us);
    wait_delay = (TICK_W'(update.cfg.line_wait_us) < bound_delay) ?
        TICK_W'(update.cfg.line_wait_us) : bound_delay;
    entry.op = update.op;
    entry.channel = update.channel;
    entry.record = update.record;
    entry.tag = update.tag;
    entry.parent = update.parent;
    entry.start = update.start;
    entry.end_seq = update.end_seq;
    entry.session_id = update.session_id;
    entry.mode = update.cfg.recovery_mode;
    entry.session = update.cfg.recovery_session;
    entry.reply_port = update.cfg.reply_port;
    entry.wait_at = now + wait_delay;
    entry.bound_at = now + bound_delay;
    return entry;
  endfunction

  // Updates are registered at the port and queued in the next cycle, so that the deadline adds
  // and the lane packing start from flops rather than from the channel pipeline.
  always_comb begin
    arrived = '0;
    for (int lane = 0; lane < GAP_UPDATES; lane++) begin
      arrived = arrived + IN_COUNT_W'(i_upd_valid[lane]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arrived_valid_r <= '0;
    end else begin
      arrived_valid_r <= i_upd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    arrived_r     <= i_upd;
    arrived_now_r <= i_now_us;
  end

  // valid lanes are packed in lane order behind the write pointer, one per bank
  always_comb begin
    in_count = '0;
    for (int lane = 0; lane < GAP_UPDATES; lane++) begin
      rank[lane] = BANK_BITS'(in_count);
      in_count   = in_count + IN_COUNT_W'(arrived_valid_r[lane]);
    end
  end

  logic [BANKS-1:0] bank_wr_en;
  logic [BANKS-1:0][ROW_BITS-1:0] bank_wr_row;
  upd_entry_t [BANKS-1:0] bank_wr_data;
  upd_entry_t [BANKS-1:0] bank_rd_data;
  logic [BANKS-1:0] bank_rd_en;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [BANK_BITS-1:0] offset;
      offset = BANK_BITS'(bank) - wr_ptr_r[BANK_BITS-1:0];
      bank_wr_en[bank] = 1'b0;
      bank_wr_row[bank] = ROW_BITS'((wr_ptr_r + PTR_W'(offset)) >> BANK_BITS);
      bank_wr_data[bank] = compact(arrived_r[0], arrived_now_r);
      for (int lane = 0; lane < GAP_UPDATES; lane++) begin
        if (arrived_valid_r[lane] && (rank[lane] == offset)) begin
          bank_wr_en[bank]   = 1'b1;
          bank_wr_data[bank] = compact(arrived_r[lane], arrived_now_r);
        end
      end
      bank_rd_en[bank] = read && (rd_ptr_r[BANK_BITS-1:0] == BANK_BITS'(bank));
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    dfh_ram_1r1w #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(upd_entry_t)),
        .LANES(1)
    ) u_ram (
        .i_clk     (i_clk),
        .i_wr_en   (bank_wr_en[bank]),
        .i_wr_addr (bank_wr_row[bank]),
        .i_wr_data (bank_wr_data[bank]),
        .i_wr_lanes(1'b1),
        .i_rd_en   (bank_rd_en[bank]),
        .i_rd_addr (rd_ptr_r[PTR_W-1:BANK_BITS]),
        .o_rd_data (bank_rd_data[bank])
    );
  end

  // record whose timers the wheel reads in the read cycle, a split's parent or a changed record
  side_t side_r[BANKS][BANK_DEPTH];

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_wr_en[bank]) begin
        side_r[bank][bank_wr_row[bank]] <= '{
            timer: (bank_wr_data[bank].op == GUPD_SPLIT) || (bank_wr_data[bank].op == GUPD_CHANGE),
            record:
            (
            bank_wr_data[bank].op == GUPD_SPLIT
            ) ?
            bank_wr_data[bank].parent
            :
            bank_wr_data[bank].record
        };
      end
    end
  end

  // one entry a cycle, read once it is in its bank
  assign read = (count_r != '0) && !i_hold;
  assign o_read = read;
  assign o_read_timer = side_r[rd_ptr_r[BANK_BITS-1:0]][rd_ptr_r[PTR_W-1:BANK_BITS]].timer;
  assign o_read_record = side_r[rd_ptr_r[BANK_BITS-1:0]][rd_ptr_r[PTR_W-1:BANK_BITS]].record;

  // The stall counts the updates in the input register and those arriving as used. Its
  // threshold is compared for every arriving count ahead, so the port only selects.
  logic [GAP_UPDATES:0] stall_at;

  always_comb begin
    for (int count = 0; count <= GAP_UPDATES; count++) begin
      stall_at[count] = (32'(count_r) + 32'(in_count) + count >= UPDATE_DEPTH - UPDATE_STALL_FREE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      valid_r  <= 1'b0;
      stall_r  <= 1'b0;
    end else begin
      wr_ptr_r <= wr_ptr_r + PTR_W'(in_count);
      rd_ptr_r <= rd_ptr_r + PTR_W'(read);
      count_r  <= count_r + FILL_W'(in_count) - FILL_W'(read);
      valid_r  <= read;
      stall_r  <= stall_at[arrived];
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      read_bank_r <= rd_ptr_r[BANK_BITS-1:0];
    end
  end

  assign o_valid = valid_r;
  assign o_entry = bank_rd_data[read_bank_r];
  assign o_stall = stall_r;
  assign o_busy  = (arrived_valid_r != '0) || (count_r != '0) || valid_r;

`ifndef SYNTHESIS
  // the stall leaves room for every decision already past the issue point
  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
        (32'(count_r) + 32'(in_count) - 32'(read)) <= UPDATE_DEPTH;
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);

  property p_lanes_stored;
    @(posedge i_clk) disable iff (!i_rst_n) ($countones(
        bank_wr_en
    )) == 32'(in_count);
  endproperty
  a_lanes_stored :
  assert property (p_lanes_stored);

  property p_side_matches;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> ($past(
        o_read_record
    ) == ((o_entry.op == GUPD_SPLIT) ? o_entry.parent : o_entry.record)) && ($past(
        o_read_timer
    ) == ((o_entry.op == GUPD_SPLIT) || (o_entry.op == GUPD_CHANGE)));
  endproperty
  a_side_matches :
  assert property (p_side_matches);
`endif

endmodule
