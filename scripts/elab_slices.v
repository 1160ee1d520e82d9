(* techmap_celltype = "$mux" *)
module elab_mux_slices (A, B, S, Y);
  parameter WIDTH = 1;
  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SLICE) begin : slice
      localparam N = WIDTH - i < SLICE ? WIDTH - i : SLICE;
      \$mux #(.WIDTH(N)) cell (.A(A[i +: N]), .B(B[i +: N]), .S(S), .Y(Y[i +: N]));
    end
  endgenerate
endmodule

(* techmap_celltype = "$bwmux" *)
module elab_bwmux_slices (A, B, S, Y);
  parameter WIDTH = 1;
  localparam SLICE = 64;

  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input [WIDTH-1:0] S;
  output [WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SLICE) begin : slice
      localparam N = WIDTH - i < SLICE ? WIDTH - i : SLICE;
      \$bwmux #(.WIDTH(N)) cell (.A(A[i +: N]), .B(B[i +: N]), .S(S[i +: N]), .Y(Y[i +: N]));
    end
  endgenerate
endmodule

// only cells whose operands and result have one width, so that no bit is extended
(* techmap_celltype = "$and $or $xor $xnor" *)
module elab_bitwise_slices (A, B, Y);
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  parameter _TECHMAP_CELLTYPE_ = "";
  localparam SLICE = 64;

  input [A_WIDTH-1:0] A;
  input [B_WIDTH-1:0] B;
  output [Y_WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = Y_WIDTH <= SLICE || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH;

  genvar i;
  generate
    for (i = 0; i < Y_WIDTH; i = i + SLICE) begin : slice
      localparam N = Y_WIDTH - i < SLICE ? Y_WIDTH - i : SLICE;
      if (_TECHMAP_CELLTYPE_ == "$and") begin : op
        \$and #(.A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(N), .B_WIDTH(N), .Y_WIDTH(N))
          cell (.A(A[i +: N]), .B(B[i +: N]), .Y(Y[i +: N]));
      end else if (_TECHMAP_CELLTYPE_ == "$or") begin : op
        \$or #(.A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(N), .B_WIDTH(N), .Y_WIDTH(N))
          cell (.A(A[i +: N]), .B(B[i +: N]), .Y(Y[i +: N]));
      end else if (_TECHMAP_CELLTYPE_ == "$xor") begin : op
        \$xor #(.A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(N), .B_WIDTH(N), .Y_WIDTH(N))
          cell (.A(A[i +: N]), .B(B[i +: N]), .Y(Y[i +: N]));
      end else begin : op
        \$xnor #(.A_SIGNED(0), .B_SIGNED(0), .A_WIDTH(N), .B_WIDTH(N), .Y_WIDTH(N))
          cell (.A(A[i +: N]), .B(B[i +: N]), .Y(Y[i +: N]));
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$not" *)
module elab_not_slices (A, Y);
  parameter A_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter Y_WIDTH = 1;
  localparam SLICE = 64;

  input [A_WIDTH-1:0] A;
  output [Y_WIDTH-1:0] Y;

  wire _TECHMAP_FAIL_ = Y_WIDTH <= SLICE || A_WIDTH != Y_WIDTH;

  genvar i;
  generate
    for (i = 0; i < Y_WIDTH; i = i + SLICE) begin : slice
      localparam N = Y_WIDTH - i < SLICE ? Y_WIDTH - i : SLICE;
      \$not #(.A_SIGNED(0), .A_WIDTH(N), .Y_WIDTH(N)) cell (.A(A[i +: N]), .Y(Y[i +: N]));
    end
  endgenerate
endmodule
