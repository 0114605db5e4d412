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
  // A part-select write shifts a narrow word left into a wide vector, so both shifts run at
  // the wider of the two widths
  localparam integer Width = A_WIDTH > Y_WIDTH ? A_WIDTH : Y_WIDTH;

  wire [Width-1:0] value = A;
  wire [Width-1:0] right = value >> B;

  generate
    if (B_SIGNED) begin : g_signed
      wire [Width-1:0] left = value << (-B);
      assign Y = B[B_WIDTH-1] ? left[Y_WIDTH-1:0] : right[Y_WIDTH-1:0];
    end else begin : g_unsigned
      assign Y = right[Y_WIDTH-1:0];
    end
  endgenerate
endmodule
