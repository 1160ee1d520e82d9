`timescale 1ns / 1ps

module tb_gls_reset;

  localparam NUM_PORTS = 8;
  localparam TIME_W = 64;
  localparam MAC_DATA_W = 128;
  localparam MAC_KEEP_W = 16;
  localparam OUT_DATA_W = 512;
  localparam OUT_KEEP_W = 64;
  localparam REQ_DATA_W = 128;
  localparam REQ_KEEP_W = 16;
  localparam PORT_W = 3;
  localparam AXI_ID_W = 6;
  localparam AXI_ADDR_W = 64;
  localparam AXI_DATA_W = 512;
  localparam AXI_STRB_W = 64;
  localparam CSR_ADDR_W = 20;
  localparam CSR_DATA_W = 32;
  localparam NUM_IRQ = 17;
  localparam CONTROLS = 10 + NUM_IRQ;

  localparam RESET_CYCLES = 4;
  localparam INIT_LIMIT = 8200;
  localparam AFTER_INIT = 200;
  localparam POLL_INTERVAL = 64;
  localparam READ_LIMIT = 64;
  localparam REG_ID = 20'h00000;
  localparam REG_STATUS = 20'h00010;
  localparam ID_VALUE = 32'h44464831;

  reg clk;
  reg rst_n;
  reg [TIME_W-1:0] ptp_time;

  // csr read channel, the only input that moves
  reg csr_arvalid;
  reg [CSR_ADDR_W-1:0] csr_araddr;

  wire out_tvalid;
  wire [OUT_DATA_W-1:0] out_tdata;
  wire [OUT_KEEP_W-1:0] out_tkeep;
  wire out_tlast;
  wire req_tvalid;
  wire [REQ_DATA_W-1:0] req_tdata;
  wire [REQ_KEEP_W-1:0] req_tkeep;
  wire req_tlast;
  wire [PORT_W-1:0] req_tdest;
  wire axi_awvalid;
  wire [AXI_ID_W-1:0] axi_awid;
  wire [AXI_ADDR_W-1:0] axi_awaddr;
  wire [7:0] axi_awlen;
  wire [2:0] axi_awsize;
  wire [1:0] axi_awburst;
  wire [3:0] axi_awcache;
  wire [2:0] axi_awprot;
  wire axi_wvalid;
  wire [AXI_DATA_W-1:0] axi_wdata;
  wire [AXI_STRB_W-1:0] axi_wstrb;
  wire axi_wlast;
  wire axi_bready;
  wire csr_awready;
  wire csr_wready;
  wire csr_bvalid;
  wire [1:0] csr_bresp;
  wire csr_arready;
  wire csr_rvalid;
  wire [CSR_DATA_W-1:0] csr_rdata;
  wire [1:0] csr_rresp;
  wire [NUM_IRQ-1:0] irq;

  dfh_top dut (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_test_mode(1'b0),
      .i_ptp_time_ns(ptp_time),
      .i_rx_tvalid({NUM_PORTS{1'b0}}),
      .i_rx_tdata({NUM_PORTS * MAC_DATA_W{1'b0}}),
      .i_rx_tkeep({NUM_PORTS * MAC_KEEP_W{1'b0}}),
      .i_rx_tlast({NUM_PORTS{1'b0}}),
      .i_rx_tuser({NUM_PORTS{1'b0}}),
      .o_out_tvalid(out_tvalid),
      .i_out_tready(1'b1),
      .o_out_tdata(out_tdata),
      .o_out_tkeep(out_tkeep),
      .o_out_tlast(out_tlast),
      .o_req_tvalid(req_tvalid),
      .i_req_tready(1'b1),
      .o_req_tdata(req_tdata),
      .o_req_tkeep(req_tkeep),
      .o_req_tlast(req_tlast),
      .o_req_tdest(req_tdest),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(1'b1),
      .o_axi_awid(axi_awid),
      .o_axi_awaddr(axi_awaddr),
      .o_axi_awlen(axi_awlen),
      .o_axi_awsize(axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot(axi_awprot),
      .o_axi_wvalid(axi_wvalid),
      .i_axi_wready(1'b1),
      .o_axi_wdata(axi_wdata),
      .o_axi_wstrb(axi_wstrb),
      .o_axi_wlast(axi_wlast),
      .i_axi_bvalid(1'b0),
      .o_axi_bready(axi_bready),
      .i_axi_bid({AXI_ID_W{1'b0}}),
      .i_axi_bresp(2'b00),
      .i_csr_awvalid(1'b0),
      .o_csr_awready(csr_awready),
      .i_csr_awaddr({CSR_ADDR_W{1'b0}}),
      .i_csr_awprot(3'b000),
      .i_csr_wvalid(1'b0),
      .o_csr_wready(csr_wready),
      .i_csr_wdata({CSR_DATA_W{1'b0}}),
      .i_csr_wstrb(4'h0),
      .o_csr_bvalid(csr_bvalid),
      .i_csr_bready(1'b1),
      .o_csr_bresp(csr_bresp),
      .i_csr_arvalid(csr_arvalid),
      .o_csr_arready(csr_arready),
      .i_csr_araddr(csr_araddr),
      .i_csr_arprot(3'b000),
      .o_csr_rvalid(csr_rvalid),
      .i_csr_rready(1'b1),
      .o_csr_rdata(csr_rdata),
      .o_csr_rresp(csr_rresp),
      .o_irq(irq)
  );

  wire [CONTROLS-1:0] controls = {
    out_tvalid,
    req_tvalid,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    csr_awready,
    csr_wready,
    csr_bvalid,
    csr_arready,
    csr_rvalid,
    irq
  };

  // outputs that must stay low without traffic or register writes
  wire [4+NUM_IRQ-1:0] starts = {out_tvalid, req_tvalid, axi_awvalid, axi_wvalid, csr_bvalid, irq};

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(negedge clk) ptp_time <= ptp_time + 64'd3;

  integer cycle;
  integer checked;
  integer errors;
  integer index;
  integer init_cycles;
  integer reads;
  reg init_done;
  reg [CSR_DATA_W-1:0] read_data;
  reg [8*64-1:0] message;

  task report_error;
    input [8*64-1:0] what;
    begin
      errors = errors + 1;
      if (errors <= 20) $display("error: cycle %0d: %0s", cycle, what);
    end
  endtask

  // inputs change at the falling edge and outputs are read 1 ns ahead of the rising edge
  task sample;
    begin
      #4;
      cycle = cycle + 1;
      if (cycle % 500 == 0) begin
        $display("cycle %0d", cycle);
        $fflush;
      end
      if (rst_n) check_controls;
    end
  endtask

  task step;
    begin
      @(negedge clk);
      sample;
    end
  endtask

  task check_controls;
    begin
      checked = checked + 1;
      if (^controls === 1'bx) begin
        for (index = 0; index < CONTROLS; index = index + 1)
          if (controls[index] === 1'bx || controls[index] === 1'bz) begin
            if (index < NUM_IRQ) $sformat(message, "o_irq[%0d] unknown", index);
            else $sformat(message, "%0s unknown", control_name(index));
            report_error(message);
          end
      end else if (starts !== 0) begin
        report_error("an output starts a transfer without traffic");
      end
      if (out_tvalid === 1'b1 && ^{out_tlast, out_tkeep} === 1'bx) report_error("o_out_tlast unknown");
      if (req_tvalid === 1'b1 && ^{req_tlast, req_tdest} === 1'bx) report_error("o_req_tlast unknown");
      if (axi_wvalid === 1'b1 && axi_wlast === 1'bx) report_error("o_axi_wlast unknown");
      if (csr_rvalid === 1'b1 && ^csr_rresp === 1'bx) report_error("o_csr_rresp unknown");
      if (csr_bvalid === 1'b1 && ^csr_bresp === 1'bx) report_error("o_csr_bresp unknown");
    end
  endtask

  function [8*16-1:0] control_name;
    input integer bit_index;
    case (bit_index - NUM_IRQ)
      0: control_name = "o_csr_rvalid";
      1: control_name = "o_csr_arready";
      2: control_name = "o_csr_bvalid";
      3: control_name = "o_csr_wready";
      4: control_name = "o_csr_awready";
      5: control_name = "o_axi_bready";
      6: control_name = "o_axi_wvalid";
      7: control_name = "o_axi_awvalid";
      8: control_name = "o_req_tvalid";
      default: control_name = "o_out_tvalid";
    endcase
  endfunction

  // a register read presented from the next falling edge, which can also end the reset
  task read_register;
    input [CSR_ADDR_W-1:0] address;
    input release_reset;
    begin
      @(negedge clk);
      if (release_reset) rst_n = 1'b1;
      csr_arvalid = 1'b1;
      csr_araddr = address;
      sample;
      reads = 0;
      while (csr_arready !== 1'b1 && reads < READ_LIMIT) begin
        step;
        reads = reads + 1;
      end
      @(negedge clk);
      csr_arvalid = 1'b0;
      sample;
      while (csr_rvalid !== 1'b1 && reads < READ_LIMIT) begin
        step;
        reads = reads + 1;
      end
      read_data = csr_rdata;
      if (reads >= READ_LIMIT) report_error("register read not answered");
      else if (csr_rresp !== 2'b00) report_error("register read answered with an error");
    end
  endtask

  initial begin
    cycle = 0;
    checked = 0;
    errors = 0;
    init_done = 1'b0;
    init_cycles = 0;
    rst_n = 1'b0;
    ptp_time = 64'd0;
    csr_arvalid = 1'b0;
    csr_araddr = {CSR_ADDR_W{1'b0}};

    // every flop and ram row starts unknown, the reset is held for a few cycles with inputs low
    repeat (RESET_CYCLES) step;

    // a read of ID in the first cycle after reset
    read_register(REG_ID, 1'b1);
    if (read_data !== ID_VALUE) report_error("ID read wrong");

    // the initialization walk, STATUS polled until bit 0 rises
    while (!init_done && cycle < INIT_LIMIT + RESET_CYCLES) begin
      repeat (POLL_INTERVAL) step;
      read_register(REG_STATUS, 1'b0);
      if (read_data[0] === 1'bx) report_error("STATUS bit 0 unknown");
      if (read_data[0] === 1'b1) begin
        init_done = 1'b1;
        init_cycles = cycle - RESET_CYCLES;
      end
    end
    if (!init_done) report_error("initialization does not complete within 8,200 cycles");
    else $display("initialization complete within %0d cycles after reset", init_cycles);
    repeat (AFTER_INIT) step;

    $display("%0d cycles checked after reset, %0d errors", checked, errors);
    if (errors == 0 && checked > 0) $display("PASS tb_gls_reset");
    else $display("FAIL tb_gls_reset");
    $finish;
  end

endmodule
