// Reduction fold for a value whose part above x^m is known to be narrow. The
// high part is extracted once and shifted up onto each term of the
// polynomial, which puts two shifts in series but needs far fewer
// multiplexers than shifting the whole value once per term.
module ipk_alu_fold_narrow
  import ipk_pkg::*;
#(
    parameter int unsigned InBits   = 767,
    parameter int unsigned HighBits = 191,
    parameter int unsigned OutBits  = 576,
    parameter int unsigned MaskBits = 576
) (
    input  logic    [  InBits-1:0] value_i,
    input  logic    [MaskBits-1:0] low_mask_i,
    input  degree_t                degree_i,
    input  degree_t                term_degree_i[4],
    input  logic    [         3:0] term_enable_i,
    output logic    [ OutBits-1:0] value_o
);

  logic [MaskBits-1:0] low;
  logic [InBits-1:0] high;
  logic [HighBits-1:0] high_part;
  logic [OutBits-1:0] terms[4];

  assign low = value_i[MaskBits-1:0] & low_mask_i;
  assign high = value_i & ~InBits'(low_mask_i);
  assign high_part = HighBits'(high >> degree_i);

  for (genvar t = 0; t < 4; t++) begin : g_term
    assign terms[t] = term_enable_i[t] ? OutBits'(high_part) << term_degree_i[t] : '0;
  end

  assign value_o = OutBits'(low) ^ terms[0] ^ terms[1] ^ terms[2] ^ terms[3];

endmodule
