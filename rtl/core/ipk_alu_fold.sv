// One reduction fold of a binary-field square: the part at and above x^m is
// shifted down onto the terms of the reduction polynomial and added back.
// The output width is a bound that holds only under the squarer's fast-path
// rule, so wider bits are dropped without a check.
module ipk_alu_fold
  import ipk_pkg::*;
#(
    parameter int unsigned InBits   = 1151,
    parameter int unsigned OutBits  = 959,
    parameter int unsigned MaskBits = 576
) (
    input  logic    [  InBits-1:0] value_i,
    input  logic    [MaskBits-1:0] low_mask_i,
    input  degree_t                shift_i      [4],
    input  logic    [         3:0] term_enable_i,
    output logic    [ OutBits-1:0] value_o
);

  logic [MaskBits-1:0] low;
  logic [  InBits-1:0] high;
  logic [ OutBits-1:0] terms[4];

  assign low  = value_i[MaskBits-1:0] & low_mask_i;
  assign high = value_i & ~InBits'(low_mask_i);

  for (genvar t = 0; t < 4; t++) begin : g_term
    assign terms[t] = term_enable_i[t] ? OutBits'(high >> shift_i[t]) : '0;
  end

  assign value_o = OutBits'(low) ^ terms[0] ^ terms[1] ^ terms[2] ^ terms[3];

endmodule
