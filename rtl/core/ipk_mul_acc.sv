// Accumulators of the product contexts, in carry-save form.
// Only one row is added per cycle, so one add datapath serves the register
// banks of all contexts and reads and writes the bank the row's tag names.
// Integer rows land at the few word offsets of their program and are added
// with a 4:2 step over the low words that can hold an integer product. The
// words above take carry-less fast-path rows only and add them by XOR. A shift
// row retires the low word, keeps its carry for bit 0 of the next add, and
// resolves the next low word, from which the next reduction digit is formed.
// For the binary fast path the accumulator is kept shifted down by m so that
// the sequencer can pick the next fold digit.
module ipk_mul_acc
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     zeroize_i,
    // High when the row belongs to a product (never for a dummy row)
    input  logic     row_valid_i,
    // Sequencer fields of the tag are not needed here
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_tag_t row_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  row_t     row_sum_i,
    input  row_t     row_carry_i,
    input  word_t    row_lookahead_i,
    input  word_t    inverse_i,
    input  degree_t  m_i,
    output acc_t     sum_o          [NumContexts],
    output acc_t     carry_o        [NumContexts],
    output logic     carry_in_o     [NumContexts],
    output word_t    quotient_o     [NumContexts],
    output high_t    high_o         [NumContexts]
);

  localparam int unsigned BoothDigits = WordBits / 2;
  localparam int unsigned DigitVectors = BoothDigits / 4;

  // An integer accumulator stays below 2^(64 (n + 1) + 2), and every integer
  // row lands within its words, so the carry vector needs only these words
  localparam int unsigned SaveWords = MaxWords + 2;
  localparam int unsigned SaveBits = SaveWords * WordBits;

  typedef logic [SaveBits-1:0] save_t;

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

  // Bank views. The testbenches check them after zeroize, so Verilator must
  // keep them although the banks are separate registers.
  acc_t sum[NumContexts]  /* verilator public_flat_rd */;
  save_t carry[NumContexts]  /* verilator public_flat_rd */;
  logic carry_in[NumContexts];
  word_t digit_vector[NumContexts][DigitVectors]  /* verilator public_flat_rd */;
  logic digit_carryless[NumContexts];
  high_t high[NumContexts]  /* verilator public_flat_rd */;
  context_t bank;

  assign bank = row_tag_i.context_id;

  // Row placement. The carry vector is zero in carry-less mode, so only
  // integer rows place it, at the offsets of the Montgomery and plain programs
  // (4 k for M rows and R(i, 0), 4 k - 1 for R(i, k)).
  acc_t  placed_sum;
  save_t placed_carry;
  logic  carryless;

  assign carryless = row_tag_i.info.carryless;

  always_comb begin
    placed_sum = acc_t'(row_sum_i) << (row_tag_i.offset * WordBits);
    unique case (row_tag_i.offset)
      offset_t'(0): placed_carry = save_t'(row_carry_i);
      offset_t'(3): placed_carry = save_t'(row_carry_i) << (3 * WordBits);
      offset_t'(4): placed_carry = save_t'(row_carry_i) << (4 * WordBits);
      offset_t'(7): placed_carry = save_t'(row_carry_i) << (7 * WordBits);
      offset_t'(8): placed_carry = save_t'(row_carry_i) << (8 * WordBits);
      default: placed_carry = '0;
    endcase
  end

  // Add. The words above SaveWords only ever see fast-path rows.
  save_t base_sum;
  save_t base_carry;
  save_t row_low;
  logic inject;
  save_t first_sum;
  save_t first_carry;
  save_t next_low;
  save_t next_carry;
  logic [AccBits-SaveBits-1:0] base_high;
  acc_t next_sum;

  always_comb begin
    base_sum = row_tag_i.first ? '0 : save_t'(sum[bank]);
    base_carry = row_tag_i.first ? '0 : carry[bank];
    row_low = save_t'(placed_sum);
    inject = !row_tag_i.first && carry_in[bank] && !carryless;

    first_sum = base_sum ^ base_carry ^ row_low;
    first_carry = (base_sum & base_carry) | (base_sum & row_low) | (base_carry & row_low);
    first_carry = {first_carry[SaveBits-2:0], inject};
    if (carryless) begin
      first_carry = '0;
    end

    next_low = first_sum ^ first_carry ^ placed_carry;
    next_carry = (first_sum & first_carry) | (first_sum & placed_carry) |
        (first_carry & placed_carry);
    next_carry = next_carry << 1;
    if (carryless) begin
      next_carry = '0;
    end

    base_high = row_tag_i.first ? '0 : sum[bank][AccBits-1:SaveBits];
    next_sum  = {base_high ^ placed_sum[AccBits-1:SaveBits], next_low};
  end

  // Low word retire and digit resolve
  logic  low_nonzero;
  logic  retire_carry;
  word_t word_sum;
  word_t word_carry;
  word_t resolve_sum;
  word_t resolve_carry;
  word_t resolved;
  word_t resolve_total;

  always_comb begin
    low_nonzero  = |next_sum[WordBits-1:0] || |next_carry[WordBits-1:0];
    retire_carry = row_tag_i.shift && low_nonzero && !carryless;
    if (row_tag_i.shift) begin
      word_sum   = next_sum[2*WordBits-1:WordBits];
      word_carry = next_carry[2*WordBits-1:WordBits];
    end else begin
      word_sum   = next_sum[WordBits-1:0];
      word_carry = next_carry[WordBits-1:0];
    end
    // One carry-save step, then the single 64-bit add
    resolve_sum = word_sum ^ word_carry ^ row_lookahead_i;
    resolve_carry = (word_sum & word_carry) | (word_sum & row_lookahead_i) |
        (word_carry & row_lookahead_i);
    resolve_carry = {resolve_carry[WordBits-2:0], retire_carry};
    if (carryless) begin
      resolved = word_sum ^ row_lookahead_i;
    end else begin
      resolved = resolve_total;
    end
  end

  ipk_mul_adder #(
      .Width(WordBits)
  ) u_resolve (
      .a_i    (resolve_sum),
      .b_i    (resolve_carry),
      .carry_i(1'b0),
      .sum_o  (resolve_total)
  );

  // Quotient multiply, first half: radix-4 partial products and two 4:2
  // levels. Integer digits are Booth digits of the constant (-2 to 2), and
  // the +1 of a negated product goes into the free low bits of the next one.
  // Carry-less digits take bit pairs as they are, with no sign. The top
  // product keeps two bits only and is formed whole.
  logic booth_one[BoothDigits];
  logic booth_two[BoothDigits];
  logic booth_negate[BoothDigits];
  word_t digit_partial[BoothDigits];
  word_t digit_level1[BoothDigits/2];
  word_t digit_level2[DigitVectors];
  word_pair_t digit_step;
  logic [1:0] top_magnitude;

  always_comb begin
    for (int unsigned k = 0; k < BoothDigits; k++) begin
      logic bit_below;
      logic bit_low;
      logic bit_high;
      bit_below = (k == 0) ? 1'b0 : inverse_i[2*k-1];
      bit_low   = inverse_i[2*k];
      bit_high  = inverse_i[2*k+1];
      if (carryless) begin
        booth_one[k] = bit_low;
        booth_two[k] = bit_high;
        booth_negate[k] = 1'b0;
      end else begin
        booth_one[k] = bit_low ^ bit_below;
        booth_two[k] = (bit_high ^ bit_low) && !(bit_low ^ bit_below);
        booth_negate[k] = bit_high && !(bit_low && bit_below);
      end
    end

    for (int unsigned k = 0; k < BoothDigits - 1; k++) begin
      digit_partial[k] = ({WordBits{booth_one[k]}} & resolved) ^
          ({WordBits{booth_two[k]}} & (resolved << 1)) ^ {WordBits{booth_negate[k]}};
      digit_partial[k] = digit_partial[k] << (2 * k);
      if (k > 0) begin
        digit_partial[k][2*k-2] = booth_negate[k-1];
      end
    end
    top_magnitude = ({2{booth_one[BoothDigits-1]}} & resolved[1:0]) ^
        ({2{booth_two[BoothDigits-1]}} & {resolved[0], 1'b0});
    digit_partial[BoothDigits-1] = '0;
    digit_partial[BoothDigits-1][WordBits-1] = top_magnitude[1] ^
        (booth_negate[BoothDigits-1] && top_magnitude[0]);
    digit_partial[BoothDigits-1][WordBits-2] = top_magnitude[0];
    digit_partial[BoothDigits-1][WordBits-4] = booth_negate[BoothDigits-2];

    for (int unsigned i = 0; i < BoothDigits / 4; i++) begin
      digit_step = word_add4(
        digit_partial[4*i],
        digit_partial[4*i+1],
        digit_partial[4*i+2],
        digit_partial[4*i+3],
        carryless
      );
      digit_level1[2*i] = digit_step.sum;
      digit_level1[2*i+1] = digit_step.carry;
    end
    for (int unsigned i = 0; i < BoothDigits / 8; i++) begin
      digit_step = word_add4(digit_level1[4*i], digit_level1[4*i+1], digit_level1[4*i+2],
                             digit_level1[4*i+3], carryless);
      digit_level2[2*i] = digit_step.sum;
      digit_level2[2*i+1] = digit_step.carry;
    end
  end

  // Register banks. Each bank clocks only when its row or zeroize arrives,
  // through clock gates instead of hold multiplexers. The written values are
  // cleared once, ahead of both banks, so zeroize wins over any row in the
  // same cycle.
  acc_t written_sum;
  save_t written_carry;
  high_t written_high;
  word_t written_digit[DigitVectors];
  logic written_carryless;

  always_comb begin
    written_sum   = next_sum;
    written_carry = next_carry;
    if (row_tag_i.shift) begin
      written_sum[SaveBits-1:0] = next_low >> WordBits;
      written_carry = next_carry >> WordBits;
    end
    written_high = high_t'(next_sum >> m_i);
    written_digit = digit_level2;
    written_carryless = carryless;
    if (zeroize_i) begin
      written_sum = '0;
      written_carry = '0;
      written_high = '0;
      written_digit = '{default: '0};
      written_carryless = 1'b0;
    end
  end

  for (genvar x = 0; x < NumContexts; x++) begin : g_bank
    logic write;
    logic bank_clk;
    logic digit_clk;
    logic high_clk;

    assign write = row_valid_i && bank == context_t'(x);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        carry_in[x] <= 1'b0;
      end else if (zeroize_i) begin
        carry_in[x] <= 1'b0;
      end else if (write) begin
        carry_in[x] <= retire_carry;
      end
    end

    ipk_clock_gate u_bank_gate (
        .clk_i        (clk_i),
        .enable_i     (zeroize_i || write),
        .test_enable_i(1'b0),
        .gated_clk_o  (bank_clk)
    );

    ipk_clock_gate u_digit_gate (
        .clk_i        (clk_i),
        .enable_i     (zeroize_i || (write && row_tag_i.form_q)),
        .test_enable_i(1'b0),
        .gated_clk_o  (digit_clk)
    );

    ipk_clock_gate u_high_gate (
        .clk_i        (clk_i),
        .enable_i     (zeroize_i || (write && row_tag_i.info.prog == ProgFast)),
        .test_enable_i(1'b0),
        .gated_clk_o  (high_clk)
    );

    acc_t  bank_sum;
    save_t bank_carry;
    word_t bank_digit     [DigitVectors];
    logic  bank_carryless;
    high_t bank_high;

    always_ff @(posedge bank_clk) begin
      bank_sum   <= written_sum;
      bank_carry <= written_carry;
    end

    always_ff @(posedge digit_clk) begin
      bank_digit <= written_digit;
      bank_carryless <= written_carryless;
    end

    always_ff @(posedge high_clk) begin
      bank_high <= written_high;
    end

    assign sum[x] = bank_sum;
    assign carry[x] = bank_carry;
    assign digit_vector[x] = bank_digit;
    assign digit_carryless[x] = bank_carryless;
    assign high[x] = bank_high;

    assign sum_o[x] = sum[x];
    assign carry_o[x] = acc_t'(carry[x]);
    assign carry_in_o[x] = carry_in[x];
    // Quotient multiply, second half: the last two 4:2 levels and the add,
    // in the issue stage of the reduction row that reads the digit
    word_t level3[DigitVectors/2];
    word_pair_t step;
    word_pair_t last_pair;

    always_comb begin
      for (int unsigned i = 0; i < DigitVectors / 4; i++) begin
        step = word_add4(
          digit_vector[x][4*i],
          digit_vector[x][4*i+1],
          digit_vector[x][4*i+2],
          digit_vector[x][4*i+3],
          digit_carryless[x]
        );
        level3[2*i] = step.sum;
        level3[2*i+1] = step.carry;
      end
      last_pair = word_add4(level3[0], level3[1], level3[2], level3[3], digit_carryless[x]);
    end

    // In carry-less mode the carry is zero and the add passes the XOR through
    ipk_mul_adder #(
        .Width(WordBits)
    ) u_quotient (
        .a_i    (last_pair.sum),
        .b_i    (last_pair.carry),
        .carry_i(1'b0),
        .sum_o  (quotient_o[x])
    );

    assign high_o[x] = high[x];
  end

`ifndef SYNTHESIS
  // The registered vectors of a digit add up to the low word of the product
  word_t digit_total;
  word_t digit_expected;

  always_comb begin
    digit_total = '0;
    digit_expected = '0;
    for (int unsigned i = 0; i < DigitVectors; i++) begin
      digit_total = carryless ? digit_total ^ digit_level2[i] : digit_total + digit_level2[i];
    end
    if (carryless) begin
      for (int unsigned i = 0; i < WordBits; i++) begin
        digit_expected ^= inverse_i[i] ? resolved << i : '0;
      end
    end else begin
      digit_expected = resolved * inverse_i;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && row_tag_i.form_q |-> digit_total == digit_expected)
  else $error("reduction digit vectors do not add up to the digit");

  // A retired Montgomery word holds exactly 0 or 2^64
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && row_tag_i.shift && !carryless |->
      (WordBits + 1)'(next_sum[WordBits-1:0]) + (WordBits + 1)'(next_carry[WordBits-1:0]) ==
      (low_nonzero ? (WordBits + 1)'(1) << WordBits : '0))
  else $error("retired accumulator word is not a multiple of 2^64");

  // Integer rows and their accumulators stay within the carry-save words
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && !carryless |->
      placed_sum[AccBits-1:SaveBits] == '0 && base_high == '0 &&
      (row_tag_i.offset == offset_t'(0) || row_tag_i.offset == offset_t'(3) ||
       row_tag_i.offset == offset_t'(4) || row_tag_i.offset == offset_t'(7) ||
       row_tag_i.offset == offset_t'(8)) &&
      (row_sum_i >> ((SaveWords - 32'(row_tag_i.offset)) * WordBits)) == '0 &&
      (row_carry_i >> ((SaveWords - 32'(row_tag_i.offset)) * WordBits)) == '0)
  else $error("integer row outside the carry-save words");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && !carryless |-> next_low[SaveBits-1] == 1'b0 && next_carry[SaveBits-1] == 1'b0)
  else $error("integer accumulator reached the top carry-save bit");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && carryless |-> row_carry_i == '0)
  else $error("carry-less row with a carry vector");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> !row_tag_i.dummy)
  else $error("dummy row reached a product accumulator");
`endif

endmodule
