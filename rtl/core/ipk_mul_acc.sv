// Accumulators of the product contexts, in carry-save form.
// Only one row is added per cycle, so one add datapath serves the register
// banks of all contexts and reads and writes the bank the row's tag names.
// Each row is placed at its word offset and added with a 4:2 step. A shift
// row (the first reduction row of a Montgomery digit) retires the low word,
// whose value is then 0 or 2^64, and keeps that carry to inject at bit 0 of
// the next add. A row marked form_q resolves the next low word and adds the
// low word of a_(i+1) b_0 that the row brings along (M(i+1,0) may not have
// been added yet). The next reduction digit is that word times the modulus
// constant, multiplied after the register. For the binary fast path the accumulator is kept shifted
// down by m so that the sequencer can pick the next fold digit.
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

  acc_t sum[NumContexts];
  acc_t carry[NumContexts];
  logic carry_in[NumContexts];
  word_t digit_word[NumContexts];
  word_t digit_inverse[NumContexts];
  logic digit_carryless[NumContexts];
  high_t high[NumContexts];
  context_t bank;

  assign bank = row_tag_i.context_id;

  // Row placement
  acc_t placed_sum;
  acc_t placed_carry;
  logic carryless;

  assign carryless = row_tag_i.info.carryless;

  always_comb begin
    placed_sum   = acc_t'(row_sum_i) << (row_tag_i.offset * WordBits);
    placed_carry = acc_t'(row_carry_i) << (row_tag_i.offset * WordBits);
  end

  // Add
  acc_t base_sum;
  acc_t base_carry;
  logic inject;
  acc_t first_sum;
  acc_t first_carry;
  acc_t next_sum;
  acc_t next_carry;

  always_comb begin
    base_sum = row_tag_i.first ? '0 : sum[bank];
    base_carry = row_tag_i.first ? '0 : carry[bank];
    inject = !row_tag_i.first && carry_in[bank] && !carryless;

    first_sum = base_sum ^ base_carry ^ placed_sum;
    first_carry = (base_sum & base_carry) | (base_sum & placed_sum) | (base_carry & placed_sum);
    first_carry = {first_carry[AccBits-2:0], inject};
    if (carryless) begin
      first_carry = '0;
    end

    next_sum = first_sum ^ first_carry ^ placed_carry;
    next_carry = (first_sum & first_carry) | (first_sum & placed_carry) | (first_carry & placed_carry);
    next_carry = next_carry << 1;
    if (carryless) begin
      next_carry = '0;
    end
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

  // Register banks. Zeroize wins over any row in the same cycle.
  acc_t  written_sum;
  acc_t  written_carry;
  high_t written_high;

  always_comb begin
    written_sum   = row_tag_i.shift ? next_sum >> WordBits : next_sum;
    written_carry = row_tag_i.shift ? next_carry >> WordBits : next_carry;
    written_high  = high_t'(next_sum >> m_i);
  end

  for (genvar x = 0; x < NumContexts; x++) begin : g_bank
    logic write;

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

    always_ff @(posedge clk_i) begin
      if (zeroize_i) begin
        sum[x] <= '0;
        carry[x] <= '0;
        digit_word[x] <= '0;
        digit_inverse[x] <= '0;
        digit_carryless[x] <= 1'b0;
        high[x] <= '0;
      end else if (write) begin
        sum[x]   <= written_sum;
        carry[x] <= written_carry;
        if (row_tag_i.form_q) begin
          digit_word[x] <= resolved;
          digit_inverse[x] <= inverse_i;
          digit_carryless[x] <= carryless;
        end
        if (row_tag_i.info.prog == ProgFast) begin
          high[x] <= written_high;
        end
      end
    end

    assign sum_o[x] = sum[x];
    assign carry_o[x] = carry[x];
    assign carry_in_o[x] = carry_in[x];
    // The multiply by the modulus constant follows the register, so the
    // reduction row that reads the digit in its issue stage carries it
    ipk_mul_word u_quotient (
        .a_i        (digit_word[x]),
        .b_i        (digit_inverse[x]),
        .carryless_i(digit_carryless[x]),
        .product_o  (quotient_o[x])
    );

    assign high_o[x] = high[x];
  end

`ifndef SYNTHESIS
  // A retired Montgomery word holds exactly 0 or 2^64
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_valid_i && row_tag_i.shift && !carryless |->
      (WordBits + 1)'(next_sum[WordBits-1:0]) + (WordBits + 1)'(next_carry[WordBits-1:0]) ==
      (low_nonzero ? (WordBits + 1)'(1) << WordBits : '0))
  else $error("retired accumulator word is not a multiple of 2^64");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid_i |-> !row_tag_i.dummy)
  else $error("dummy row reached a product accumulator");
`endif

endmodule
