module dfh_out_rows
  import dfh_pkg::*;
  import dfh_out_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // packets to read, in walk order
    input  logic      i_req_valid,
    input  read_req_t i_req,
    output logic      o_req_pop,

    // port payload
    input  logic [NUM_PORTS-1:0]            i_port_valid,
    output logic [NUM_PORTS-1:0]            o_port_ready,
    input  logic [NUM_PORTS-1:0][TAG_W-1:0] i_port_tag,
    input  logic [NUM_PORTS-1:0][ROW_W-1:0] i_port_data,
    input  logic [NUM_PORTS-1:0]            i_port_last,

    // rows of released packets
    input  logic             i_rel_valid,
    input  logic [ROW_W-1:0] i_rel_data,
    input  logic             i_rel_last,
    output logic             o_rel_take,

    // window rows from i_release_row up to o_wr_row are live
    input  logic [ROW_INDEX_W-1:0]            i_release_row,
    output logic [ROW_INDEX_W-1:0]            o_wr_row,
    output logic                              o_window_full,
    output logic [WINDOW_ROWS-1:0][ROW_W-1:0] o_window
);

  logic [ROW_INDEX_W-1:0] wr_row_r;
  logic [PACKET_ROWS_W-1:0] packet_row_r;
  logic [WINDOW_ROWS-1:0][ROW_W-1:0] window_r;

  logic [ROW_INDEX_W-1:0] occupancy;
  logic room;
  logic take;
  logic source_valid;
  logic source_last;
  logic [ROW_W-1:0] source_data;
  logic last_row;
  logic [PACKET_ROWS_W+6:0] bytes_after;

  // rows below the release point no longer count, and a release ahead of the
  // reader makes the occupancy negative while the tail of a cut packet drains
  assign occupancy = wr_row_r - i_release_row;
  assign room = occupancy[ROW_INDEX_W-1] || (occupancy < ROW_INDEX_W'(WINDOW_ROWS));
  assign o_window_full = !room;

  always_comb begin
    o_port_ready = '0;
    if (i_req_valid && room && !i_req.from_release) begin
      o_port_ready[i_req.port] = 1'b1;
    end
  end

  assign source_valid = i_req.from_release ? i_rel_valid : i_port_valid[i_req.port];
  assign source_last = i_req.from_release ? i_rel_last : i_port_last[i_req.port];
  assign source_data = i_req.from_release ? i_rel_data : i_port_data[i_req.port];
  assign take = i_req_valid && room && source_valid;
  assign o_rel_take = take && i_req.from_release;
  assign bytes_after = {1'b0, packet_row_r + 1'b1, 6'b0};
  assign last_row = (bytes_after >= (PACKET_ROWS_W + 7)'(i_req.payload_len));
  assign o_req_pop = take && last_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_row_r     <= '0;
      packet_row_r <= '0;
    end else if (take) begin
      wr_row_r     <= wr_row_r + 1'b1;
      packet_row_r <= last_row ? '0 : packet_row_r + 1'b1;
    end
  end

  // row storage
  always_ff @(posedge i_clk) begin
    if (take) begin
      window_r[wr_row_r[WINDOW_SLOT_W-1:0]] <= source_data;
    end
  end

  assign o_wr_row = wr_row_r;
  assign o_window = window_r;

`ifndef SYNTHESIS
  property p_tag_matches;
    @(posedge i_clk) disable iff (!i_rst_n) (take && !i_req.from_release) |-> (i_port_tag[i_req.port] == i_req.tag);
  endproperty
  a_tag_matches :
  assert property (p_tag_matches);

  property p_last_matches;
    @(posedge i_clk) disable iff (!i_rst_n) take |-> (source_last == last_row);
  endproperty
  a_last_matches :
  assert property (p_last_matches);

  property p_one_ready;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_port_ready
    );
  endproperty
  a_one_ready :
  assert property (p_one_ready);
`endif

endmodule
