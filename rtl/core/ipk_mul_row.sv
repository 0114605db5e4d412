// Row multiplier: one 64-bit digit times one 256-bit chunk.
// The issued row is registered, its 64 partial products are compressed to
// four vectors in the next stage and to one sum and one carry in the stage
// after, which feeds the accumulators. Next to it a 64 x 64 multiplier forms
// the low word of the lookahead pair that a reduction row carries, its tree in
// the second stage and its last 4:2 step and carry-propagate add in the third.
// Every adder is a carry-save adder whose carry is gated in carry-less mode, so
// the sum vector is then the XOR of the partial products and the carry vector
// stays zero.
module ipk_mul_row
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     zeroize_i,
    input  logic     issue_valid_i,
    input  row_tag_t issue_tag_i,
    input  word_t    issue_digit_i,
    input  chunk_t   issue_chunk_i,
    input  word_t    issue_lookahead_a_i,
    input  word_t    issue_lookahead_b_i,
    output logic     inflight_valid_o   [InflightRows],
    output row_tag_t inflight_tag_o     [InflightRows],
    output logic     result_valid_o,
    output row_tag_t result_tag_o,
    output row_t     result_sum_o,
    output row_t     result_carry_o,
    output word_t    result_lookahead_o
);

  localparam int unsigned Partials = WordBits;
  localparam int unsigned FirstOut = 4;

  typedef struct packed {
    row_t sum;
    row_t carry;
  } pair_t;

  function automatic pair_t add3(row_t a, row_t b, row_t c, logic carryless);
    pair_t out;
    out.sum   = a ^ b ^ c;
    out.carry = ((a & b) | (a & c) | (b & c)) << 1;
    if (carryless) begin
      out.carry = '0;
    end
    return out;
  endfunction

  // 4:2 step built from two carry-save adders
  function automatic pair_t add4(row_t a, row_t b, row_t c, row_t d, logic carryless);
    pair_t first;
    first = add3(a, b, c, carryless);
    return add3(first.sum, first.carry, d, carryless);
  endfunction

  typedef struct packed {
    word_t sum;
    word_t carry;
  } word_pair_t;

  function automatic word_pair_t word_add3(word_t a, word_t b, word_t c, logic carryless);
    word_pair_t out;
    out.sum   = a ^ b ^ c;
    out.carry = ((a & b) | (a & c) | (b & c)) << 1;
    if (carryless) begin
      out.carry = '0;
    end
    return out;
  endfunction

  function automatic word_pair_t word_add4(word_t a, word_t b, word_t c, word_t d, logic carryless);
    word_pair_t first;
    first = word_add3(a, b, c, carryless);
    return word_add3(first.sum, first.carry, d, carryless);
  endfunction

  // Issue register
  logic stage1_valid;
  row_tag_t stage1_tag;
  word_t stage1_digit;
  chunk_t stage1_chunk;
  word_t stage1_lookahead_a;
  word_t stage1_lookahead_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage1_valid <= 1'b0;
    end else if (zeroize_i) begin
      stage1_valid <= 1'b0;
    end else begin
      stage1_valid <= issue_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      stage1_tag <= '0;
      stage1_digit <= '0;
      stage1_chunk <= '0;
      stage1_lookahead_a <= '0;
      stage1_lookahead_b <= '0;
    end else if (issue_valid_i) begin
      stage1_tag <= issue_tag_i;
      stage1_digit <= issue_digit_i;
      stage1_chunk <= issue_chunk_i;
      stage1_lookahead_a <= issue_lookahead_a_i;
      stage1_lookahead_b <= issue_lookahead_b_i;
    end
  end

  // Partial products and the first four 4:2 levels
  row_t partial[Partials];
  row_t level1[Partials/2];
  row_t level2[Partials/4];
  row_t level3[Partials/8];
  row_t level4[Partials/16];
  pair_t step;
  logic stage1_carryless;

  assign stage1_carryless = stage1_tag.info.carryless;

  always_comb begin
    for (int unsigned i = 0; i < Partials; i++) begin
      partial[i] = stage1_digit[i] ? (row_t'(stage1_chunk) << i) : '0;
    end
    for (int unsigned i = 0; i < Partials / 4; i++) begin
      step = add4(partial[4*i], partial[4*i+1], partial[4*i+2], partial[4*i+3], stage1_carryless);
      level1[2*i] = step.sum;
      level1[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < Partials / 8; i++) begin
      step = add4(level1[4*i], level1[4*i+1], level1[4*i+2], level1[4*i+3], stage1_carryless);
      level2[2*i] = step.sum;
      level2[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < Partials / 16; i++) begin
      step = add4(level2[4*i], level2[4*i+1], level2[4*i+2], level2[4*i+3], stage1_carryless);
      level3[2*i] = step.sum;
      level3[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < Partials / 32; i++) begin
      step = add4(level3[4*i], level3[4*i+1], level3[4*i+2], level3[4*i+3], stage1_carryless);
      level4[2*i] = step.sum;
      level4[2*i+1] = step.carry;
    end
  end

  // Lookahead low word, partial products and four 4:2 levels
  word_t look_partial[WordBits];
  word_t look_level1[WordBits/2];
  word_t look_level2[WordBits/4];
  word_t look_level3[WordBits/8];
  word_t look_level4[WordBits/16];
  word_pair_t look_step;

  always_comb begin
    for (int unsigned i = 0; i < WordBits; i++) begin
      look_partial[i] = stage1_lookahead_b[i] ? (stage1_lookahead_a << i) : '0;
    end
    for (int unsigned i = 0; i < WordBits / 4; i++) begin
      look_step = word_add4(
        look_partial[4*i],
        look_partial[4*i+1],
        look_partial[4*i+2],
        look_partial[4*i+3],
        stage1_carryless
      );
      look_level1[2*i] = look_step.sum;
      look_level1[2*i+1] = look_step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 8; i++) begin
      look_step = word_add4(
        look_level1[4*i],
        look_level1[4*i+1],
        look_level1[4*i+2],
        look_level1[4*i+3],
        stage1_carryless
      );
      look_level2[2*i] = look_step.sum;
      look_level2[2*i+1] = look_step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 16; i++) begin
      look_step = word_add4(
        look_level2[4*i],
        look_level2[4*i+1],
        look_level2[4*i+2],
        look_level2[4*i+3],
        stage1_carryless
      );
      look_level3[2*i] = look_step.sum;
      look_level3[2*i+1] = look_step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 32; i++) begin
      look_step = word_add4(
        look_level3[4*i],
        look_level3[4*i+1],
        look_level3[4*i+2],
        look_level3[4*i+3],
        stage1_carryless
      );
      look_level4[2*i] = look_step.sum;
      look_level4[2*i+1] = look_step.carry;
    end
  end

  // Compression register
  logic stage2_valid;
  row_tag_t stage2_tag;
  row_t stage2_vector[FirstOut];
  word_t stage2_lookahead[FirstOut];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage2_valid <= 1'b0;
    end else if (zeroize_i) begin
      stage2_valid <= 1'b0;
    end else begin
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      stage2_tag <= '0;
      for (int unsigned i = 0; i < FirstOut; i++) begin
        stage2_vector[i] <= '0;
        stage2_lookahead[i] <= '0;
      end
    end else if (stage1_valid) begin
      stage2_tag <= stage1_tag;
      for (int unsigned i = 0; i < FirstOut; i++) begin
        stage2_vector[i] <= level4[i];
        stage2_lookahead[i] <= look_level4[i];
      end
    end
  end

  // Last 4:2 level
  pair_t final_pair;
  assign final_pair = add4(
      stage2_vector[0],
      stage2_vector[1],
      stage2_vector[2],
      stage2_vector[3],
      stage2_tag.info.carryless
  );

  // Last lookahead 4:2 level and its carry-propagate add
  word_pair_t look_pair;
  word_t lookahead;

  assign look_pair = word_add4(
      stage2_lookahead[0],
      stage2_lookahead[1],
      stage2_lookahead[2],
      stage2_lookahead[3],
      stage2_tag.info.carryless
  );

  // In carry-less mode the carry is zero and the add passes the XOR through
  ipk_mul_adder #(
      .Width(WordBits)
  ) u_lookahead (
      .a_i    (look_pair.sum),
      .b_i    (look_pair.carry),
      .carry_i(1'b0),
      .sum_o  (lookahead)
  );

  logic stage3_valid;
  row_tag_t stage3_tag;
  pair_t stage3_pair;
  word_t stage3_lookahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage3_valid <= 1'b0;
    end else if (zeroize_i) begin
      stage3_valid <= 1'b0;
    end else begin
      stage3_valid <= stage2_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      stage3_tag <= '0;
      stage3_pair <= '0;
      stage3_lookahead <= '0;
    end else if (stage2_valid) begin
      stage3_tag <= stage2_tag;
      stage3_pair <= final_pair;
      stage3_lookahead <= lookahead;
    end
  end

  assign inflight_valid_o[0] = stage1_valid;
  assign inflight_valid_o[1] = stage2_valid;
  assign inflight_valid_o[2] = stage3_valid;
  assign inflight_tag_o[0] = stage1_tag;
  assign inflight_tag_o[1] = stage2_tag;
  assign inflight_tag_o[2] = stage3_tag;

  assign result_valid_o = stage3_valid;
  assign result_tag_o = stage3_tag;
  assign result_sum_o = stage3_pair.sum;
  assign result_carry_o = stage3_pair.carry;
  assign result_lookahead_o = stage3_lookahead;

endmodule
