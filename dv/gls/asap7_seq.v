// Stand-ins for the sequential cells of asap7sc7p5t_SEQ_RVT_TT_220101.v in Verilator runs. Their
// edge tables are evaluated as ordered logic there, so a flop on a gated clock can take the data of
// the same edge. The functions and pins are the platform's, without tables, timing checks or delays.
// Icarus runs use the platform file unchanged.

// flops, rising edge

module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;
  always @(posedge CLK) QN <= !D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(posedge CLK) Q <= D;
endmodule

// flops, falling edge

module DFFLQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input D, CLK;
  always @(negedge CLK) QN <= !D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(negedge CLK) Q <= D;
endmodule

// flop with asynchronous reset and set, reset winning as in the platform table

module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input D, RESETN, SETN, CLK;
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!RESETN) QN <= 1'b1;
    else if (!SETN) QN <= 1'b0;
    else QN <= !D;
endmodule

// scan flops

module SDFHx1_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFHx2_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFHx3_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFHx4_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(posedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx1_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx2_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx3_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule

module SDFLx4_ASAP7_75t_R (
    QN,
    D,
    SE,
    SI,
    CLK
);
  output reg QN;
  input D, SE, SI, CLK;
  always @(negedge CLK) QN <= !(SE ? SI : D);
endmodule

// latches, transparent while the clock is high

module DHLx1_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(D or CLK) if (CLK) Q <= D;
endmodule

module DHLx2_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(D or CLK) if (CLK) Q <= D;
endmodule

module DHLx3_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(D or CLK) if (CLK) Q <= D;
endmodule

// latches, transparent while the clock is low

module DLLx1_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(D or CLK) if (!CLK) Q <= D;
endmodule

module DLLx2_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(D or CLK) if (!CLK) Q <= D;
endmodule

module DLLx3_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input D, CLK;
  always @(D or CLK) if (!CLK) Q <= D;
endmodule
