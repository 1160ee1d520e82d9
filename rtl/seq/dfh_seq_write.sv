module dfh_seq_write
  import dfh_pkg::*;
  import dfh_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // decision, stage 3
    input logic        [CHANNEL_W-1:0] i_channel,
    input event_kind_e                 i_kind,
    input line_e                       i_line,
    input seq_line_t                   i_row_line,
    input logic        [    SEQ_W-1:0] i_first_seq,
    input logic                        i_line_update,

    // output copy of the decision, stage 4
    input line_e          i_out_line,
    input logic           i_enable,
    input logic           i_status,
    input logic           i_dec_valid,
    input port_decision_t i_dec,
    input logic           i_dlv_valid,
    input dlv_entry_t     i_dlv,
    input logic           i_cnt_valid,
    input cnt_event_t     i_cnt,
    input logic           i_halt,
    input seq_gap_out_t   i_gap,

    // the decided row, stage 4
    input logic                      i_decided_valid,
    input logic                      i_decided_hit,
    input logic      [CHANNEL_W-1:0] i_decided_channel,
    input seq_core_t                 i_decided_core,

    // rows on their way into the ram, newest first
    output logic                     o_write_valid,
    output logic     [CHANNEL_W-1:0] o_write_channel,
    output seq_row_t                 o_write_row,
    output seq_row_t                 o_written_row,

    output logic                             o_dec_valid,
    output port_decision_t                   o_dec,
    output logic                             o_dlv_valid,
    output dlv_entry_t                       o_dlv,
    output logic                             o_cnt_valid,
    output cnt_event_t                       o_cnt,
    output logic                             o_status_valid,
    output chan_status_t                     o_status,
    output logic                             o_halt_valid,
    output logic           [  CHANNEL_W-1:0] o_halt_channel,
    output logic                             o_gap_cmd_valid,
    output gap_cmd_t                         o_gap_cmd,
    output logic                             o_hold_valid,
    output hold_entry_t                      o_hold,
    output logic           [GAP_UPDATES-1:0] o_gap_upd_valid,
    output gap_update_t    [GAP_UPDATES-1:0] o_gap_upd
);

  // a count word, two words per step range, one for a discarded lost count and two for a direct
  // range, padded to threes
  localparam int NUM_TERMS = (2 * GAP_CMD_UOPS + 6) / 3 * 3;
  localparam int DISCARD_TERM = 2 * GAP_CMD_UOPS + 1;
  localparam int NUM_NODES = 3 * NUM_TERMS - 4;
  localparam int FIRST_STEPS = NUM_TERMS / 3;
  localparam int FIRST_WORDS = 2 * FIRST_STEPS;

  // stage 4, skew sample and row assembly
  event_kind_e                                 kind_r;
  line_e                                       pkt_line_r;
  seq_line_t                                   line_r;
  logic                                        match_t_r;
  logic                                        match_h1_r;
  logic                                        match_h2_r;
  logic           [      SEQ_W-1:0]            first_seq_r;
  logic                                        line_update_r;
  seq_line_t                                   line;
  seq_line_t                                   line_nxt;
  seq_row_t                                    row;
  chan_status_t                                status;

  // stage 5, outputs from the output copy of the decision
  line_e                                       out_line_r;
  logic                                        status_valid_r;
  chan_status_t                                status_r;
  logic           [  CHANNEL_W-1:0]            halt_channel_r;
  logic                                        dec_valid_r;
  port_decision_t                              dec_r;
  logic                                        dlv_valid_r;
  dlv_entry_t                                  dlv_r;
  logic                                        cnt_valid_r;
  cnt_event_t                                  cnt_r;
  logic                                        halt_r;
  // the discarded lost count is taken in stage 4 only
  /* verilator lint_off UNUSEDSIGNAL */
  seq_gap_out_t                                gap_r;
  /* verilator lint_on UNUSEDSIGNAL */
  gap_cmd_t                                    cmd;
  hold_entry_t                                 hold;
  dlv_entry_t                                  dlv;
  cnt_event_t                                  cnt;
  logic           [    COUNT_W-1:0]            kept_count;
  logic           [    COUNT_W-1:0]            recovered_kept;
  logic           [  DISCARDED_W:0]            recovered_change;

  // lost count in carry-save form, its terms and first level in stage 4
  logic                                        lost_entry;
  logic           [      SEQ_W-1:0]            lost_term        [              NUM_TERMS];
  logic           [      SEQ_W-1:0]            lost_first       [NUM_TERMS + FIRST_WORDS];
  logic           [FIRST_WORDS-1:0][SEQ_W-1:0] lost_level_r;
  logic           [      SEQ_W-1:0]            lost_tree        [              NUM_NODES];

  // rows on their way into the ram
  logic                                        h1_valid_r;
  logic           [  CHANNEL_W-1:0]            h1_channel_r;
  seq_line_t                                   h2_line_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_update_r  <= 1'b0;
      status_valid_r <= 1'b0;
      dec_valid_r    <= 1'b0;
      dlv_valid_r    <= 1'b0;
      cnt_valid_r    <= 1'b0;
      halt_r         <= 1'b0;
      gap_r          <= '0;
    end else begin
      line_update_r  <= i_line_update;
      status_valid_r <= i_status;
      dec_valid_r    <= i_dec_valid;
      dlv_valid_r    <= i_dlv_valid;
      cnt_valid_r    <= i_cnt_valid;
      halt_r         <= i_halt;
      gap_r          <= i_gap;
    end
  end

  always_ff @(posedge i_clk) begin
    match_t_r   <= i_decided_valid && i_decided_hit && (i_decided_channel == i_channel);
    match_h1_r  <= o_write_valid && (o_write_channel == i_channel);
    match_h2_r  <= h1_valid_r && (h1_channel_r == i_channel);
    kind_r      <= i_kind;
    pkt_line_r  <= i_line;
    line_r      <= i_row_line;
    first_seq_r <= i_first_seq;
  end

  always_ff @(posedge i_clk) begin
    out_line_r     <= i_out_line;
    dec_r          <= i_dec;
    dlv_r          <= i_dlv;
    cnt_r          <= i_cnt;
    status_r       <= status;
    halt_channel_r <= i_decided_channel;
  end

  // stage 4, line fields from the three newest rows, then the skew sample
  always_comb begin
    line = line_r;
    if (match_h2_r) begin
      line = h2_line_r;
    end
    if (match_h1_r) begin
      line = o_written_row.line;
    end
    if (match_t_r) begin
      line = o_write_row.line;
    end
  end

  always_comb begin
    line_nxt = line;

    if (line_update_r) begin
      if (pkt_line_r == LINE_A) begin
        line_nxt.last_a_seq = first_seq_r;
        if (i_decided_core.b_seen && (line.last_b_seq == first_seq_r)) begin
          line_nxt.skew_ns =
              i_decided_core.last_b_ns[SKEW_W-1:0] - i_decided_core.last_a_ns[SKEW_W-1:0];
        end
      end else begin
        line_nxt.last_b_seq = first_seq_r;
        if (i_decided_core.a_seen && (line.last_a_seq == first_seq_r)) begin
          line_nxt.skew_ns =
              i_decided_core.last_b_ns[SKEW_W-1:0] - i_decided_core.last_a_ns[SKEW_W-1:0];
        end
      end
    end

    if (i_decided_valid && (kind_r == EVENT_CHANNEL_RESET)) begin
      line_nxt = '0;
    end

    row.core = i_decided_core;
    row.line = line_nxt;
  end

  // status of the decided row, sent with the output copy a stage later
  always_comb begin
    status               = '0;
    status.channel       = i_decided_channel;
    status.frontier      = row.core.frontier;
    status.high_mark     = row.core.high_mark;
    status.skew_ns       = row.line.skew_ns;
    status.last_a_ns     = row.core.last_a_ns[31:0];
    status.last_b_ns     = row.core.last_b_ns[31:0];
    status.open_gaps     = row.core.open_gaps;
    status.session_valid = row.core.session_valid;
    status.quiesced      = !i_enable;
    status.halted        = row.core.halted;
    status.a_stale       = row.core.a_stale;
  end

  // range ends become counts, off the decision loop
  always_comb begin
    kept_count = COUNT_W'(gap_r.kept_end - gap_r.kept_start);

    cmd = gap_r.cmd;
    for (int index = 0; index < GAP_CMD_UOPS; index++) begin
      if (gap_r.cmd_range[index]) begin
        cmd.uops[index].content.count =
            wide_sub(gap_r.cmd.uops[index].content.count, gap_r.cmd.uops[index].content.seq);
      end
    end

    hold = gap_r.hold;
    hold.header.head_skip = COUNT_W'(gap_r.kept_start - gap_r.first_seq);
    hold.header.count = kept_count;

    dlv = dlv_r;
    if (dlv_r.kind == ITEM_MARKER) begin
      dlv.count = wide_sub(dlv_r.count, dlv_r.seq);
    end else if (dlv_r.kind == ITEM_PACKET) begin
      dlv.count = SEQ_W'(kept_count);
      dlv.head_skip = COUNT_W'(gap_r.kept_start - gap_r.first_seq);
      dlv.lost_before = gap_r.dlv_lost ? wide_sub(dlv_r.seq, dlv_r.lost_before) : '0;
    end
  end

  // The lost count sums up to eight ranges. Each range adds its end and the complement of its
  // start, and the terms are reduced in carry-save form, so only one carry chain follows the
  // subtractions. The terms are taken from the output copy in stage 4 and reduced by one level
  // there, because the whole sum does not fit the cycle of stage 5.
  always_comb begin
    lost_term = '{default: '0};
    for (int index = 0; index < GAP_CMD_UOPS; index++) begin
      lost_term[2*index+1] = '0;
      lost_term[2*index+2] = '0;
      if (i_gap.cmd_range[index]) begin
        lost_term[2*index+1] = i_gap.cmd.uops[index].content.count;
        lost_term[2*index+2] = ~i_gap.cmd.uops[index].content.seq;
      end
    end

    lost_entry = 1'b1;
    lost_term[NUM_TERMS-2] = '0;
    lost_term[NUM_TERMS-1] = '0;
    if (i_dlv_valid && (i_dlv.kind == ITEM_MARKER)) begin
      lost_term[NUM_TERMS-2] = i_dlv.count;
      lost_term[NUM_TERMS-1] = ~i_dlv.seq;
    end else if (i_dlv_valid && (i_dlv.kind == ITEM_PACKET) && i_gap.dlv_lost) begin
      lost_term[NUM_TERMS-2] = i_dlv.seq;
      lost_term[NUM_TERMS-1] = ~i_dlv.lost_before;
    end else begin
      lost_entry = 1'b0;
    end

    // lost ranges that a merge discarded leave the count again
    lost_term[DISCARD_TERM] = ~i_gap.discarded;

    // the ones that complete the negated starts and the discarded count
    lost_term[0] = SEQ_W'($countones({1'b1, lost_entry, i_gap.cmd_range}));

    // each step replaces three terms by their sum and carry words
    for (int index = 0; index < NUM_TERMS; index++) begin
      lost_first[index] = lost_term[index];
    end
    for (int step = 0; step < FIRST_STEPS; step++) begin
      lost_first[NUM_TERMS+2*step] =
          lost_first[3*step] ^ lost_first[3*step+1] ^ lost_first[3*step+2];
      lost_first[NUM_TERMS+2*step+1] = ((lost_first[3*step] & lost_first[3*step+1]) |
          (lost_first[3*step] & lost_first[3*step+2]) |
          (lost_first[3*step+1] & lost_first[3*step+2])) << 1;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int word = 0; word < FIRST_WORDS; word++) begin
      lost_level_r[word] <= lost_first[NUM_TERMS+word];
    end
  end

  // stage 5, the rest of the tree and the carry chain
  always_comb begin
    lost_tree = '{default: '0};
    for (int word = 0; word < FIRST_WORDS; word++) begin
      lost_tree[NUM_TERMS+word] = lost_level_r[word];
    end
    for (int step = FIRST_STEPS; step < NUM_TERMS - 2; step++) begin
      lost_tree[NUM_TERMS+2*step] = lost_tree[3*step] ^ lost_tree[3*step+1] ^ lost_tree[3*step+2];
      lost_tree[NUM_TERMS+2*step+1] = ((lost_tree[3*step] & lost_tree[3*step+1]) |
          (lost_tree[3*step] & lost_tree[3*step+2]) |
          (lost_tree[3*step+1] & lost_tree[3*step+2])) << 1;
    end

    cnt = cnt_r;
    cnt.lost = wide_add(lost_tree[NUM_NODES-2], lost_tree[NUM_NODES-1]);

    // reply messages kept, less those of the held segments that the decision discarded
    recovered_kept = '0;
    if (gap_r.kept_valid && (out_line_r inside {LINE_RETRANS, LINE_SNAPSHOT})) begin
      recovered_kept = kept_count;
    end
    recovered_change = (DISCARDED_W + 1)'(recovered_kept) -
        (DISCARDED_W + 1)'(gap_r.discarded_recovered);
    cnt.recovered = recovered_change;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_write_valid <= 1'b0;
      h1_valid_r    <= 1'b0;
    end else begin
      o_write_valid <= i_decided_valid && i_decided_hit;
      h1_valid_r    <= o_write_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_write_channel <= i_decided_channel;
    o_write_row     <= row;
    h1_channel_r    <= o_write_channel;
    o_written_row   <= o_write_row;
    h2_line_r       <= o_written_row.line;
  end

  // outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid     <= 1'b0;
      o_dlv_valid     <= 1'b0;
      o_cnt_valid     <= 1'b0;
      o_status_valid  <= 1'b0;
      o_halt_valid    <= 1'b0;
      o_gap_cmd_valid <= 1'b0;
      o_hold_valid    <= 1'b0;
      o_gap_upd_valid <= '0;
    end else begin
      o_dec_valid     <= dec_valid_r;
      o_dlv_valid     <= dlv_valid_r;
      o_cnt_valid     <= cnt_valid_r;
      o_status_valid  <= status_valid_r;
      o_halt_valid    <= halt_r;
      o_gap_cmd_valid <= gap_r.cmd_valid;
      o_hold_valid    <= gap_r.hold_valid;
      o_gap_upd_valid <= gap_r.upd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_dec          <= dec_r;
    o_dlv          <= dlv;
    o_cnt          <= cnt;
    o_gap_cmd      <= cmd;
    o_hold         <= hold;
    o_gap_upd      <= gap_r.upd;
    o_halt_channel <= halt_channel_r;
    o_status       <= status_r;
  end

`ifndef SYNTHESIS
  // the stage-4 level must take every term, or the rest of the tree would read zeros
  initial begin
    assert (NUM_TERMS % 3 == 0)
    else $fatal(1, "dfh_seq_write: the lost-count terms must split into threes");
  end
`endif

endmodule
