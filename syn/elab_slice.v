// Wide cell slicing for the check pass

// Split every wide bitwise cell into 64-bit slices before `check`. The loop
// check copies a port for each bit edge, so a 3,000-bit mux costs seconds
// and the units with arrays of structures took minutes. Slicing keeps every
// bit connection and only moves the cell boundaries.

(* techmap_celltype = "$mux" *)
module ntv_elab_slice_mux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam SLICE = 64;
  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input S;
  output [WIDTH-1:0] Y;
  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;
  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SLICE) begin : g_slice
      localparam W = (WIDTH - i < SLICE) ? WIDTH - i : SLICE;
      \$mux #(
          .WIDTH(W)
      ) u_slice (
          .A(A[i+W-1:i]),
          .B(B[i+W-1:i]),
          .S(S),
          .Y(Y[i+W-1:i])
      );
    end
  endgenerate
endmodule

(* techmap_celltype = "$bwmux" *)
module ntv_elab_slice_bwmux (
    A,
    B,
    S,
    Y
);
  parameter WIDTH = 1;
  localparam SLICE = 64;
  input [WIDTH-1:0] A;
  input [WIDTH-1:0] B;
  input [WIDTH-1:0] S;
  output [WIDTH-1:0] Y;
  wire _TECHMAP_FAIL_ = WIDTH <= SLICE;
  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + SLICE) begin : g_slice
      localparam W = (WIDTH - i < SLICE) ? WIDTH - i : SLICE;
      \$bwmux #(
          .WIDTH(W)
      ) u_slice (
          .A(A[i+W-1:i]),
          .B(B[i+W-1:i]),
          .S(S[i+W-1:i]),
          .Y(Y[i+W-1:i])
      );
    end
  endgenerate
endmodule

// Only cells whose operands already have the result width are sliced, so
// no sign or zero extension has to be repeated here
(* techmap_celltype = "$and $or $xor $xnor" *)
module ntv_elab_slice_bitwise (
    A,
    B,
    Y
);
  parameter _TECHMAP_CELLTYPE_ = "";
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  localparam SLICE = 64;
  input [A_WIDTH-1:0] A;
  input [B_WIDTH-1:0] B;
  output [Y_WIDTH-1:0] Y;
  wire _TECHMAP_FAIL_ = Y_WIDTH <= SLICE || A_WIDTH != Y_WIDTH || B_WIDTH != Y_WIDTH;
  genvar i;
  generate
    for (i = 0; i < Y_WIDTH; i = i + SLICE) begin : g_slice
      localparam W = (Y_WIDTH - i < SLICE) ? Y_WIDTH - i : SLICE;
      if (_TECHMAP_CELLTYPE_ == "$and") begin : g_and
        \$and #(
            .A_SIGNED(0),
            .B_SIGNED(0),
            .A_WIDTH(W),
            .B_WIDTH(W),
            .Y_WIDTH(W)
        ) u_slice (
            .A(A[i+W-1:i]),
            .B(B[i+W-1:i]),
            .Y(Y[i+W-1:i])
        );
      end else if (_TECHMAP_CELLTYPE_ == "$or") begin : g_or
        \$or #(
            .A_SIGNED(0),
            .B_SIGNED(0),
            .A_WIDTH(W),
            .B_WIDTH(W),
            .Y_WIDTH(W)
        ) u_slice (
            .A(A[i+W-1:i]),
            .B(B[i+W-1:i]),
            .Y(Y[i+W-1:i])
        );
      end else if (_TECHMAP_CELLTYPE_ == "$xor") begin : g_xor
        \$xor #(
            .A_SIGNED(0),
            .B_SIGNED(0),
            .A_WIDTH(W),
            .B_WIDTH(W),
            .Y_WIDTH(W)
        ) u_slice (
            .A(A[i+W-1:i]),
            .B(B[i+W-1:i]),
            .Y(Y[i+W-1:i])
        );
      end else begin : g_xnor
        \$xnor #(
            .A_SIGNED(0),
            .B_SIGNED(0),
            .A_WIDTH(W),
            .B_WIDTH(W),
            .Y_WIDTH(W)
        ) u_slice (
            .A(A[i+W-1:i]),
            .B(B[i+W-1:i]),
            .Y(Y[i+W-1:i])
        );
      end
    end
  endgenerate
endmodule

(* techmap_celltype = "$not" *)
module ntv_elab_slice_not (
    A,
    Y
);
  parameter A_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter Y_WIDTH = 1;
  localparam SLICE = 64;
  input [A_WIDTH-1:0] A;
  output [Y_WIDTH-1:0] Y;
  wire _TECHMAP_FAIL_ = Y_WIDTH <= SLICE || A_WIDTH != Y_WIDTH;
  genvar i;
  generate
    for (i = 0; i < Y_WIDTH; i = i + SLICE) begin : g_slice
      localparam W = (Y_WIDTH - i < SLICE) ? Y_WIDTH - i : SLICE;
      \$not #(
          .A_SIGNED(0),
          .A_WIDTH(W),
          .Y_WIDTH(W)
      ) u_slice (
          .A(A[i+W-1:i]),
          .Y(Y[i+W-1:i])
      );
    end
  endgenerate
endmodule
