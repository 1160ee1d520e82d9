module dfh_hdr_extract
  import dfh_pkg::*;
(
    input logic i_clk,
    input logic i_valid,
    input logic i_late_valid,

    // packet and its descriptor, in the cycle the descriptor is read
    input logic      [WINDOW_W-1:0] i_window,
    input logic      [   LEN_W-1:0] i_payload_len,
    input line_e                    i_line,
    // reserved bits of the descriptor are never read
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_cfg_t                i_desc,
    /* verilator lint_on UNUSEDSIGNAL */

    // two cycles later
    output logic     [       SEQ_W-1:0] o_seq,
    output logic                        o_seq_64,
    output logic     [     COUNT_W-1:0] o_count,
    output logic                        o_heartbeat,
    output logic     [SESSION_ID_W-1:0] o_session_id,
    output logic     [       SEQ_W-1:0] o_last_applied,
    output logic                        o_snap_begin,
    output logic                        o_snap_end,
    output logic                        o_malformed,
    output framing_t                    o_framing
);

  localparam int FIELD_END_W = OFFSET_W + 2;
  localparam int SEQ_BYTES = SEQ_W / 8;
  localparam int COUNT_BYTES = COUNT_W / 8;

  typedef logic [SEQ_BYTES-1:0][7:0] seq_bytes_t;

  // descriptor fields still needed after the shift
  typedef struct packed {
    logic         seq_64;
    logic         seq_big_endian;
    logic         per_message;
    field_width_e count_width;
    logic         count_big_endian;
    logic         hb_match;
    logic         hb_count_zero;
    logic [7:0]   hb_value;
    logic [7:0]   hb_mask;
    logic [4:0]   session_len;
    logic [7:0]   begin_mask;
    logic [7:0]   end_mask;
  } late_cfg_t;

  // 4 or 8 bytes in either order, zero extended
  function automatic logic [SEQ_W-1:0] assemble_seq(input seq_bytes_t bytes, input logic wide,
                                                    input logic big_endian);
    logic [SEQ_W-1:0] result;
    result = '0;
    for (int index = 0; index < 8; index++) begin
      if (wide || (index < 4)) begin
        if (!big_endian) begin
          result[8*index+:8] = bytes[index];
        end else if (wide) begin
          result[8*(7-index)+:8] = bytes[index];
        end else begin
          result[8*(3-index)+:8] = bytes[index];
        end
      end
    end
    return result;
  endfunction

  // field end against the usable part of the window
  function automatic logic past_end(input logic [OFFSET_W-1:0] offset, input logic [4:0] bytes,
                                    input logic [FIELD_END_W-1:0] bound);
    return (FIELD_END_W'(offset) + FIELD_END_W'(bytes)) > bound;
  endfunction

  // stage 1, coarse shift and bounds
  logic [SEQ_BYTES-1:0][7:0] seq_field;
  logic [COUNT_BYTES-1:0][7:0] count_field;
  logic [0:0][7:0] hb_field;
  logic [SESSION_ID_BYTES-1:0][7:0] session_field;
  logic [SEQ_BYTES-1:0][7:0] applied_field;
  logic [0:0][7:0] flag_field;

  dfh_hdr_field #(
      .BYTES(SEQ_BYTES)
  ) u_seq_field (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .i_window(i_window),
      .i_offset(i_desc.seq_offset),
      .o_bytes (seq_field)
  );

  dfh_hdr_field #(
      .BYTES(COUNT_BYTES)
  ) u_count_field (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .i_window(i_window),
      .i_offset(i_desc.count_offset),
      .o_bytes (count_field)
  );

  dfh_hdr_field #(
      .BYTES(1)
  ) u_hb_field (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .i_window(i_window),
      .i_offset(i_desc.hb_offset),
      .o_bytes (hb_field)
  );

  dfh_hdr_field #(
      .BYTES(SESSION_ID_BYTES)
  ) u_session_field (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .i_window(i_window),
      .i_offset(i_desc.session_offset),
      .o_bytes (session_field)
  );

  dfh_hdr_field #(
      .BYTES(SEQ_BYTES)
  ) u_applied_field (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .i_window(i_window),
      .i_offset(i_desc.last_applied_offset),
      .o_bytes (applied_field)
  );

  dfh_hdr_field #(
      .BYTES(1)
  ) u_flag_field (
      .i_clk   (i_clk),
      .i_enable(i_valid),
      .i_window(i_window),
      .i_offset(i_desc.flag_offset),
      .o_bytes (flag_field)
  );

  late_cfg_t cfg_r;
  framing_t framing_r;
  logic snapshot_r;
  logic bounds_malformed_r;

  logic [FIELD_END_W-1:0] limit;
  logic [3:0] seq_bytes;
  logic bounds_malformed;
  always_comb begin
    limit = (i_payload_len >= LEN_W'(WINDOW_BYTES)) ? FIELD_END_W'(WINDOW_BYTES) :
        FIELD_END_W'(i_payload_len);
    seq_bytes = i_desc.seq_64 ? 4'd8 : 4'd4;
    bounds_malformed = past_end(i_desc.seq_offset, 5'(seq_bytes), limit);
    if (i_desc.per_message) begin
      if ((i_desc.count_width == FIELD_4_BYTES) || (i_desc.count_width == FIELD_8_BYTES)) begin
        bounds_malformed = 1'b1;
      end
      if (past_end(
              i_desc.count_offset, (i_desc.count_width == FIELD_1_BYTE) ? 5'd1 : 5'd2, limit
          )) begin
        bounds_malformed = 1'b1;
      end
    end
    if (i_desc.hb_match && past_end(i_desc.hb_offset, 5'd1, limit)) begin
      bounds_malformed = 1'b1;
    end
    if (i_desc.session_len > 5'(SESSION_ID_BYTES)) begin
      bounds_malformed = 1'b1;
    end
    if ((i_desc.session_len != '0) && past_end(
            i_desc.session_offset, i_desc.session_len, limit
        )) begin
      bounds_malformed = 1'b1;
    end
    if (LEN_W'(i_desc.first_msg_offset) > i_payload_len) begin
      bounds_malformed = 1'b1;
    end
    if (i_line == LINE_SNAPSHOT) begin
      if (past_end(
              i_desc.last_applied_offset, 5'(seq_bytes), limit
          ) || past_end(
              i_desc.flag_offset, 5'd1, limit
          )) begin
        bounds_malformed = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      cfg_r <= '{
          seq_64: i_desc.seq_64,
          seq_big_endian: i_desc.seq_big_endian,
          per_message: i_desc.per_message,
          count_width: i_desc.count_width,
          count_big_endian: i_desc.count_big_endian,
          hb_match: i_desc.hb_match,
          hb_count_zero: i_desc.hb_count_zero,
          hb_value: i_desc.hb_value,
          hb_mask: i_desc.hb_mask,
          session_len: i_desc.session_len,
          begin_mask: i_desc.begin_mask,
          end_mask: i_desc.end_mask
      };
      framing_r <= '{
          per_message: i_desc.per_message,
          first_msg_offset: i_desc.first_msg_offset,
          len_offset: i_desc.len_offset,
          len_width: i_desc.len_width,
          len_big_endian: i_desc.len_big_endian,
          len_adder: i_desc.len_adder
      };
      snapshot_r <= (i_line == LINE_SNAPSHOT);
      bounds_malformed_r <= bounds_malformed;
    end
  end

  // stage 2, field values
  logic [COUNT_W-1:0] count;
  logic heartbeat;
  logic malformed;
  logic [SESSION_ID_W-1:0] session_id;

  always_comb begin
    if (!cfg_r.per_message) begin
      count = COUNT_W'(1);
    end else if (cfg_r.count_width == FIELD_1_BYTE) begin
      count = COUNT_W'(count_field[0]);
    end else if (cfg_r.count_big_endian) begin
      count = {count_field[0], count_field[1]};
    end else begin
      count = {count_field[1], count_field[0]};
    end

    heartbeat = (cfg_r.per_message && cfg_r.hb_count_zero && (count == '0)) ||
        (cfg_r.hb_match && ((hb_field[0] & cfg_r.hb_mask) == cfg_r.hb_value));
    malformed = bounds_malformed_r || (cfg_r.per_message && (count == '0) && !heartbeat);

    for (int index = 0; index < SESSION_ID_BYTES; index++) begin
      session_id[8*index+:8] = (index < 32'(cfg_r.session_len)) ? session_field[index] : 8'h00;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_late_valid) begin
      o_seq <= assemble_seq(seq_field, cfg_r.seq_64, cfg_r.seq_big_endian);
      o_seq_64 <= cfg_r.seq_64;
      o_count <= count;
      o_heartbeat <= heartbeat;
      o_session_id <= session_id;
      o_last_applied <= snapshot_r ? assemble_seq(
          applied_field, cfg_r.seq_64, cfg_r.seq_big_endian
      ) : '0;
      o_snap_begin <= snapshot_r && ((flag_field[0] & cfg_r.begin_mask) != '0);
      o_snap_end <= snapshot_r && ((flag_field[0] & cfg_r.end_mask) != '0);
      o_malformed <= malformed;
      o_framing <= framing_r;
    end
  end

endmodule
