// Row multiplier: one 64-bit digit times one 256-bit chunk.
// The issued row is registered, its 64 partial products are compressed to
// four vectors in the next stage and to one sum and one carry in the stage
// after, which feeds the accumulators. Next to it a 64 x 64 multiplier forms
// the low word of the lookahead pair that a reduction row carries, its tree in
// the second stage and its last 4:2 step and carry-propagate add in the third.
// Every 4:2 step is an ipk_mul_compressor whose carries are gated in
// carry-less mode, so the sum vector is then the XOR of the partial products
// and the carry vector stays zero.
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

  // Width of a step of tree level L from its lowest column: its 2^(L+1)
  // partial products, the highest shifted up by 2^(L+1) - 1, and one more
  // column for each of the 2L full-adder rows down to it
  function automatic int unsigned step_width(int unsigned level, int unsigned low);
    int unsigned top;
    top = low + (2 << level) - 1 + ChunkBits + 2 * level;
    return (top < RowBits ? top : RowBits) - low;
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
  logic stage1_carryless;
  row_t partial[Partials];
  row_t level1[Partials/2];
  row_t level2[Partials/4];
  row_t level3[Partials/8];
  row_t level4[Partials/16];

  assign stage1_carryless = stage1_tag.info.carryless;

  always_comb begin
    for (int unsigned i = 0; i < Partials; i++) begin
      partial[i] = stage1_digit[i] ? (row_t'(stage1_chunk) << i) : '0;
    end
  end

  // Every step works on the columns its inputs can reach, because synthesis
  // keeps the steps as separate modules and cannot see the zero columns.
  for (genvar i = 0; i < Partials / 4; i++) begin : g_level1
    localparam int unsigned Low = 4 * i;
    localparam int unsigned Width = step_width(1, Low);

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (partial[4*i][Low+:Width]),
        .b_i        (partial[4*i+1][Low+:Width]),
        .c_i        (partial[4*i+2][Low+:Width]),
        .d_i        (partial[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign level1[2*i]   = row_t'(sum) << Low;
    assign level1[2*i+1] = row_t'(carry) << Low;
  end

  for (genvar i = 0; i < Partials / 8; i++) begin : g_level2
    localparam int unsigned Low = 8 * i;
    localparam int unsigned Width = step_width(2, Low);

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (level1[4*i][Low+:Width]),
        .b_i        (level1[4*i+1][Low+:Width]),
        .c_i        (level1[4*i+2][Low+:Width]),
        .d_i        (level1[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign level2[2*i]   = row_t'(sum) << Low;
    assign level2[2*i+1] = row_t'(carry) << Low;
  end

  for (genvar i = 0; i < Partials / 16; i++) begin : g_level3
    localparam int unsigned Low = 16 * i;
    localparam int unsigned Width = step_width(3, Low);

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (level2[4*i][Low+:Width]),
        .b_i        (level2[4*i+1][Low+:Width]),
        .c_i        (level2[4*i+2][Low+:Width]),
        .d_i        (level2[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign level3[2*i]   = row_t'(sum) << Low;
    assign level3[2*i+1] = row_t'(carry) << Low;
  end

  for (genvar i = 0; i < Partials / 32; i++) begin : g_level4
    localparam int unsigned Low = 32 * i;
    localparam int unsigned Width = step_width(4, Low);

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (level3[4*i][Low+:Width]),
        .b_i        (level3[4*i+1][Low+:Width]),
        .c_i        (level3[4*i+2][Low+:Width]),
        .d_i        (level3[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign level4[2*i]   = row_t'(sum) << Low;
    assign level4[2*i+1] = row_t'(carry) << Low;
  end

  // Lookahead low word, partial products and four 4:2 levels
  word_t look_partial[WordBits];
  word_t look_level1[WordBits/2];
  word_t look_level2[WordBits/4];
  word_t look_level3[WordBits/8];
  word_t look_level4[WordBits/16];

  always_comb begin
    for (int unsigned i = 0; i < WordBits; i++) begin
      look_partial[i] = stage1_lookahead_b[i] ? (stage1_lookahead_a << i) : '0;
    end
  end

  for (genvar i = 0; i < WordBits / 4; i++) begin : g_look_level1
    localparam int unsigned Low = 4 * i;
    localparam int unsigned Width = WordBits - Low;

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (look_partial[4*i][Low+:Width]),
        .b_i        (look_partial[4*i+1][Low+:Width]),
        .c_i        (look_partial[4*i+2][Low+:Width]),
        .d_i        (look_partial[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign look_level1[2*i]   = word_t'(sum) << Low;
    assign look_level1[2*i+1] = word_t'(carry) << Low;
  end

  for (genvar i = 0; i < WordBits / 8; i++) begin : g_look_level2
    localparam int unsigned Low = 8 * i;
    localparam int unsigned Width = WordBits - Low;

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (look_level1[4*i][Low+:Width]),
        .b_i        (look_level1[4*i+1][Low+:Width]),
        .c_i        (look_level1[4*i+2][Low+:Width]),
        .d_i        (look_level1[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign look_level2[2*i]   = word_t'(sum) << Low;
    assign look_level2[2*i+1] = word_t'(carry) << Low;
  end

  for (genvar i = 0; i < WordBits / 16; i++) begin : g_look_level3
    localparam int unsigned Low = 16 * i;
    localparam int unsigned Width = WordBits - Low;

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (look_level2[4*i][Low+:Width]),
        .b_i        (look_level2[4*i+1][Low+:Width]),
        .c_i        (look_level2[4*i+2][Low+:Width]),
        .d_i        (look_level2[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign look_level3[2*i]   = word_t'(sum) << Low;
    assign look_level3[2*i+1] = word_t'(carry) << Low;
  end

  for (genvar i = 0; i < WordBits / 32; i++) begin : g_look_level4
    localparam int unsigned Low = 32 * i;
    localparam int unsigned Width = WordBits - Low;

    logic [Width-1:0] sum;
    logic [Width-1:0] carry;

    ipk_mul_compressor #(
        .Width(Width)
    ) u_step (
        .a_i        (look_level3[4*i][Low+:Width]),
        .b_i        (look_level3[4*i+1][Low+:Width]),
        .c_i        (look_level3[4*i+2][Low+:Width]),
        .d_i        (look_level3[4*i+3][Low+:Width]),
        .carryless_i(stage1_carryless),
        .sum_o      (sum),
        .carry_o    (carry)
    );

    assign look_level4[2*i]   = word_t'(sum) << Low;
    assign look_level4[2*i+1] = word_t'(carry) << Low;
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

  ipk_mul_compressor #(
      .Width(RowBits)
  ) u_final (
      .a_i        (stage2_vector[0]),
      .b_i        (stage2_vector[1]),
      .c_i        (stage2_vector[2]),
      .d_i        (stage2_vector[3]),
      .carryless_i(stage2_tag.info.carryless),
      .sum_o      (final_pair.sum),
      .carry_o    (final_pair.carry)
  );

  // Last lookahead 4:2 level and its carry-propagate add
  word_t look_sum;
  word_t look_carry;
  word_t lookahead;

  ipk_mul_compressor #(
      .Width(WordBits)
  ) u_look_final (
      .a_i        (stage2_lookahead[0]),
      .b_i        (stage2_lookahead[1]),
      .c_i        (stage2_lookahead[2]),
      .d_i        (stage2_lookahead[3]),
      .carryless_i(stage2_tag.info.carryless),
      .sum_o      (look_sum),
      .carry_o    (look_carry)
  );

  // In carry-less mode the carry is zero and the add passes the XOR through
  ipk_mul_adder #(
      .Width(WordBits)
  ) u_lookahead (
      .a_i    (look_sum),
      .b_i    (look_carry),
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
