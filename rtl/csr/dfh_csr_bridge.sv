module dfh_csr_bridge
  import dfh_pkg::*;
#(
    parameter int FIELD_W = 13
) (
    input logic i_clk,
    input logic i_rst_n,

    // requests of the read and write engines
    input  logic                  i_read_request,
    input  logic [   FIELD_W-1:0] i_read_fields,
    input  logic                  i_write_request,
    input  logic [   FIELD_W-1:0] i_write_fields,
    input  logic [CSR_DATA_W-1:0] i_write_data,
    output logic                  o_write_done,
    output logic                  o_read_done,

    // register window of the unit
    output logic                  o_valid,
    input  logic                  i_ready,
    output logic                  o_write,
    output logic [   FIELD_W-1:0] o_fields,
    output logic [CSR_DATA_W-1:0] o_wdata,
    input  logic                  i_rvalid,

    output logic o_busy
);

  typedef enum logic [1:0] {
    BRIDGE_IDLE      = 2'd0,
    BRIDGE_REQUEST   = 2'd1,
    BRIDGE_READ_WAIT = 2'd2
  } bridge_state_e;

  bridge_state_e                  state_r;
  logic                           write_r;
  logic          [   FIELD_W-1:0] fields_r;
  logic          [CSR_DATA_W-1:0] wdata_r;
  logic                           last_read_r;
  logic                           grant_read;

  // one request at a time, reads and writes alternate when both wait
  assign grant_read = i_read_request && (!i_write_request || !last_read_r);
  assign o_write_done = (state_r == BRIDGE_REQUEST) && i_ready && write_r;
  assign o_read_done = ((state_r == BRIDGE_READ_WAIT) ||
                        ((state_r == BRIDGE_REQUEST) && i_ready && !write_r)) && i_rvalid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= BRIDGE_IDLE;
      last_read_r <= 1'b0;
    end else begin
      case (state_r)
        BRIDGE_IDLE: begin
          if (i_read_request || i_write_request) begin
            state_r     <= BRIDGE_REQUEST;
            last_read_r <= grant_read;
          end
        end
        BRIDGE_REQUEST: begin
          if (i_ready) begin
            state_r <= (write_r || o_read_done) ? BRIDGE_IDLE : BRIDGE_READ_WAIT;
          end
        end
        BRIDGE_READ_WAIT: begin
          if (i_rvalid) begin
            state_r <= BRIDGE_IDLE;
          end
        end
        default: state_r <= BRIDGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == BRIDGE_IDLE) begin
      write_r  <= !grant_read;
      fields_r <= grant_read ? i_read_fields : i_write_fields;
      wdata_r  <= i_write_data;
    end
  end

  assign o_valid  = (state_r == BRIDGE_REQUEST);
  assign o_write  = write_r;
  assign o_fields = fields_r;
  assign o_wdata  = wdata_r;
  assign o_busy   = (state_r != BRIDGE_IDLE);

`ifndef SYNTHESIS
  property p_request_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> o_valid && $stable(
        {o_write, o_fields, o_wdata}
    );
  endproperty
  a_request_stable :
  assert property (p_request_stable);

  property p_no_stray_data;
    @(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> (state_r == BRIDGE_READ_WAIT) || (o_valid && !o_write);
  endproperty
  a_no_stray_data :
  assert property (p_no_stray_data);
`endif

endmodule
