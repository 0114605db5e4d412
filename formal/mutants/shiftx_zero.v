// Techmap for the miters: an indexed read past the end of a vector reads zero, the same in both copies
(* techmap_celltype = "$shiftx" *)
module shiftx_zero #(
    parameter A_SIGNED = 0,
    parameter B_SIGNED = 0,
    parameter A_WIDTH  = 1,
    parameter B_WIDTH  = 1,
    parameter Y_WIDTH  = 1
) (
    input  [A_WIDTH-1:0] A,
    input  [B_WIDTH-1:0] B,
    output [Y_WIDTH-1:0] Y
);
  generate
    if (B_SIGNED) begin : g_signed
      wire [A_WIDTH-1:0] right = A >> B;
      wire [A_WIDTH-1:0] left = A << (-B);
      assign Y = B[B_WIDTH-1] ? left : right;
    end else begin : g_unsigned
      wire [A_WIDTH-1:0] right = A >> B;
      assign Y = right;
    end
  endgenerate
endmodule
