// Last step of a binary square: the quotient by f(x) is multiplied by the low
// terms 1 + x^k1 + x^k2 + x^k3 and added to the spread low half of the
// operand, and the sum is cut below x^m.
module ipk_alu_fold
  import ipk_pkg::*;
#(
    parameter int unsigned Bits          = 576,
    parameter int unsigned LowBits       = 288,
    parameter int unsigned QuotientBits  = 575,
    parameter int unsigned TermShiftBits = 9
) (
    input  logic    [     LowBits-1:0] low_i,
    input  logic    [QuotientBits-1:0] quotient_i,
    input  logic    [        Bits-1:0] low_mask_i,
    input  degree_t                    term_degree_i[1:3],
    input  logic    [             3:0] term_enable_i,
    output logic    [        Bits-1:0] value_o
);

  logic [Bits-1:0] low_spread;
  logic [Bits-1:0] terms      [4];

  always_comb begin
    low_spread = '0;
    for (int i = 0; i < LowBits; i++) begin
      if (2 * i < Bits) begin
        low_spread[2*i] = low_i[i];
      end
    end
  end

  for (genvar t = 1; t < 4; t++) begin : g_term
    assign terms[t] = term_enable_i[t] ? Bits'(quotient_i) << term_degree_i[t][TermShiftBits-1:0] : '0;
  end

  assign terms[0] = term_enable_i[0] ? Bits'(quotient_i) : '0;

  assign value_o  = (low_spread ^ terms[0] ^ terms[1] ^ terms[2] ^ terms[3]) & low_mask_i;

endmodule
