// Low word of a 64 x 64 product, integer or carry-less: partial products,
// 4:2 steps with carries gated in carry-less mode, and one prefix add
module ipk_mul_word
  import ipk_pkg::*;
(
    input  word_t a_i,
    input  word_t b_i,
    input  logic  carryless_i,
    output word_t product_o
);

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  function automatic pair_t add3(word_t a, word_t b, word_t c, logic carryless);
    pair_t out;
    out.sum   = a ^ b ^ c;
    out.carry = ((a & b) | (a & c) | (b & c)) << 1;
    if (carryless) begin
      out.carry = '0;
    end
    return out;
  endfunction

  function automatic pair_t add4(word_t a, word_t b, word_t c, word_t d, logic carryless);
    pair_t first;
    first = add3(a, b, c, carryless);
    return add3(first.sum, first.carry, d, carryless);
  endfunction

  // Partial products and 4:2 levels down to one pair
  word_t partial[WordBits];
  word_t level1[WordBits/2];
  word_t level2[WordBits/4];
  word_t level3[WordBits/8];
  word_t level4[WordBits/16];
  pair_t step;
  pair_t last_pair;

  always_comb begin
    for (int unsigned i = 0; i < WordBits; i++) begin
      partial[i] = b_i[i] ? (a_i << i) : '0;
    end
    for (int unsigned i = 0; i < WordBits / 4; i++) begin
      step = add4(partial[4*i], partial[4*i+1], partial[4*i+2], partial[4*i+3], carryless_i);
      level1[2*i] = step.sum;
      level1[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 8; i++) begin
      step = add4(level1[4*i], level1[4*i+1], level1[4*i+2], level1[4*i+3], carryless_i);
      level2[2*i] = step.sum;
      level2[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 16; i++) begin
      step = add4(level2[4*i], level2[4*i+1], level2[4*i+2], level2[4*i+3], carryless_i);
      level3[2*i] = step.sum;
      level3[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 32; i++) begin
      step = add4(level3[4*i], level3[4*i+1], level3[4*i+2], level3[4*i+3], carryless_i);
      level4[2*i] = step.sum;
      level4[2*i+1] = step.carry;
    end
    last_pair = add4(level4[0], level4[1], level4[2], level4[3], carryless_i);
  end

  // In carry-less mode the carry is zero and the add passes the XOR through
  ipk_mul_adder #(
      .Width(WordBits)
  ) u_adder (
      .a_i    (last_pair.sum),
      .b_i    (last_pair.carry),
      .carry_i(1'b0),
      .sum_o  (product_o)
  );

endmodule
