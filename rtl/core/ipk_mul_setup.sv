// Multiplier curve set-up: moduli, Montgomery constants and fold table.
// The moduli arrive word by word on the set-up bus. CfgStart loads the
// binary polynomial into the field modulus register and then runs the three
// inverses mod 2^64 (or x^64) bit-serially, one bit a cycle, with busy_o high.
// The fold table says, for each digit distance t, whether the fold of digit
// j + t lands in the window of digit j.
module ipk_mul_setup
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
#(
    parameter type cfg_t = cfg_wr_t
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        cfg_valid_i,
    input  cfg_t        cfg_i,
    output logic        busy_o,
    output curve_mode_t mode_o,
    output elem_t       field_modulus_o,
    output elem_t       order_modulus_o,
    output derived_t    derived_o,
    output logic        seed_valid_o,
    output word_t       seed_o
);

  localparam int unsigned TermBits = DegreeBits + 1;

  curve_mode_t mode;
  elem_t field_modulus;
  elem_t order_modulus;
  word_t field_inverse;
  word_t order_inverse;
  word_t poly_inverse;
  logic [MaxDigits-1:0] table_wait;
  digit_index_t table_digits;
  chunk_index_t table_chunks;
  logic busy;
  logic [StepBits-1:0] step;

  word_t field_partial;
  word_t order_partial;
  word_t poly_partial;

  // Polynomial images
  elem_t poly_full;
  elem_t poly_low;
  word_t poly_word0;

  always_comb begin
    poly_low = '0;
    poly_low[0] = 1'b1;
    poly_low[mode.k3] = 1'b1;
    if (mode.pentanomial) begin
      poly_low[mode.k2] = 1'b1;
      poly_low[mode.k1] = 1'b1;
    end
    poly_full = poly_low;
    poly_full[mode.m] = 1'b1;
    poly_word0 = poly_low[WordBits-1:0];
  end

  // Fold table
  logic [MaxDigits-1:0] fold_wait;
  digit_index_t digits;
  chunk_index_t fold_chunks;

  function automatic logic lands(int unsigned distance, degree_t term, degree_t m);
    logic [TermBits:0] low;
    logic [TermBits:0] high;
    low  = (TermBits + 1)'(distance * WordBits) + (TermBits + 1)'(term);
    high = low + (TermBits + 1)'(WordBits - 1);
    return (high >= (TermBits + 1)'(m)) && (low <= (TermBits + 1)'(m) + (TermBits + 1)'(WordBits - 1));
  endfunction

  always_comb begin
    fold_wait = '0;
    for (int unsigned t = 1; t < MaxDigits; t++) begin
      fold_wait[t] = lands(t, '0, mode.m) || lands(t, mode.k3, mode.m) ||
          (mode.pentanomial && (lands(t, mode.k2, mode.m) || lands(t, mode.k1, mode.m)));
    end
    digits = digit_index_t'(((mode.m - degree_t'(2)) >> 6) + degree_t'(1));
    fold_chunks = chunk_index_t'((mode.k3 >> 8) + degree_t'(1));
  end

  // Set-up registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode <= '0;
      busy <= 1'b0;
      step <= '0;
    end else if (cfg_valid_i && cfg_i.sel == CfgMode) begin
      mode <= curve_mode_t'(cfg_i.data[$bits(curve_mode_t)-1:0]);
    end else if (cfg_valid_i && cfg_i.sel == CfgStart) begin
      busy <= 1'b1;
      step <= StepBits'(1);
    end else if (busy) begin
      step <= step + 1'b1;
      if (step == StepBits'(InverseSteps - 1)) begin
        busy <= 1'b0;
      end
    end
  end

  // Words above the word counts are cleared at start, because the rows
  // read whole chunks of the moduli
  elem_t field_mask;
  elem_t order_mask;

  always_comb begin
    for (int unsigned w = 0; w < MaxWords; w++) begin
      field_mask[w*WordBits+:WordBits] = (w < 32'(mode.words_p)) ? '1 : '0;
      order_mask[w*WordBits+:WordBits] = (w < 32'(mode.words_n)) ? '1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cfg_valid_i && cfg_i.sel == CfgModP) begin
      field_modulus[cfg_i.index*WordBits+:WordBits] <= cfg_i.data;
    end else if (cfg_valid_i && cfg_i.sel == CfgStart && mode.field_mode == FieldBinaryMont) begin
      field_modulus <= poly_full;
    end else if (cfg_valid_i && cfg_i.sel == CfgStart && mode.field_mode == FieldBinaryFast) begin
      field_modulus <= poly_low;
    end else if (cfg_valid_i && cfg_i.sel == CfgStart) begin
      field_modulus <= field_modulus & field_mask;
    end
    if (cfg_valid_i && cfg_i.sel == CfgModN) begin
      order_modulus[cfg_i.index*WordBits+:WordBits] <= cfg_i.data;
    end else if (cfg_valid_i && cfg_i.sel == CfgStart) begin
      order_modulus <= order_modulus & order_mask;
    end
  end

  // Fold table, which steers the row sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_wait   <= '0;
      table_digits <= '0;
      table_chunks <= '0;
    end else if (cfg_valid_i && cfg_i.sel == CfgStart) begin
      table_wait   <= fold_wait;
      table_digits <= digits;
      table_chunks <= fold_chunks;
    end
  end

  // Running products of the integer loops
  word_t field_next;
  word_t order_next;

  ipk_mul_adder #(
      .Width(WordBits)
  ) u_field_step (
      .a_i    (field_partial),
      .b_i    (field_modulus[WordBits-1:0] << step),
      .carry_i(1'b0),
      .sum_o  (field_next)
  );

  ipk_mul_adder #(
      .Width(WordBits)
  ) u_order_step (
      .a_i    (order_partial),
      .b_i    (order_modulus[WordBits-1:0] << step),
      .carry_i(1'b0),
      .sum_o  (order_next)
  );

  // Bit-serial inverses. The integer ones keep p y = -1 and the carry-less
  // one keeps f y = 1 on the bits done so far.
  always_ff @(posedge clk_i) begin
    if (cfg_valid_i && cfg_i.sel == CfgStart) begin
      field_inverse <= word_t'(1);
      order_inverse <= word_t'(1);
      poly_inverse  <= word_t'(1);
      field_partial <= field_modulus[WordBits-1:0];
      order_partial <= order_modulus[WordBits-1:0];
      poly_partial  <= poly_word0;
    end else if (busy) begin
      if (!field_partial[step]) begin
        field_inverse[step] <= 1'b1;
        field_partial <= field_next;
      end
      if (!order_partial[step]) begin
        order_inverse[step] <= 1'b1;
        order_partial <= order_next;
      end
      if (poly_partial[step]) begin
        poly_inverse[step] <= 1'b1;
        poly_partial <= poly_partial ^ (poly_word0 << step);
      end
    end
  end

  assign busy_o = busy;
  assign mode_o = mode;
  assign field_modulus_o = field_modulus;
  assign order_modulus_o = order_modulus;
  assign derived_o = '{
          field_inverse: field_inverse,
          order_inverse: order_inverse,
          poly_inverse: poly_inverse,
          digits: table_digits,
          fold_chunks: table_chunks,
          fold_wait: table_wait
      };
  assign seed_valid_o = cfg_valid_i && cfg_i.sel == CfgSeed;
  assign seed_o = cfg_i.data;

`ifndef SYNTHESIS
  // Set-up writes only while idle
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy |-> !cfg_valid_i || cfg_i.sel == CfgSeed)
  else $error("set-up write while the constants are being computed");

  // The full polynomial must fit the word count, and on the fast path a fold
  // must land below its own digit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_valid_i && cfg_i.sel == CfgStart && mode.field_mode == FieldBinaryMont |->
      32'(mode.m) < 32'(mode.words_p) * WordBits)
  else $error("polynomial does not fit the field word count");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_valid_i && cfg_i.sel == CfgStart && mode.field_mode == FieldBinaryFast |->
      32'(mode.k3) + WordBits <= 32'(mode.m) && 32'(mode.m) <= 32'(mode.words_p) * WordBits)
  else $error("polynomial outside the fast path");
`endif

endmodule
