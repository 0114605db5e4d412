// Squaring in GF(2^m) for the fast-path polynomials. The operand is spread to
// even bit positions and reduced by three folds, each of which moves the part
// above x^m down by at least m - k3 bits. The first two folds run in the
// issue cycle and are registered, and the last fold runs on the register in
// the following cycles while the result chunks are read out.
module ipk_alu_squarer
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    localparam int unsigned Bits = Cfg.max_words * WordBits
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               zeroize_i,
    input  logic               load_i,
    input  logic    [Bits-1:0] operand_i,
    input  logic    [Bits-1:0] low_mask_i,
    input  degree_t            shift_i      [4],
    input  degree_t            term_degree_i[4],
    input  logic    [     3:0] term_enable_i,
    output logic    [Bits-1:0] square_o
);

  // Degree bounds after each fold, taken at m = Bits with the smallest
  // m - k3 that the fast-path rule allows (3 (m - k3) >= m - 1)
  localparam int unsigned MinGap = (Bits + 1) / 3;
  localparam int unsigned SpreadBits = 2 * Bits - 1;
  localparam int unsigned Fold1Bits = SpreadBits - MinGap;
  localparam int unsigned Fold2Bits = Fold1Bits - MinGap;
  localparam int unsigned HighBits = Fold2Bits - Bits;

  localparam int unsigned LowBits = (Bits + 1) / 2;
  localparam int unsigned HalfBits = (Fold1Bits + 1) / 2;

  logic [LowBits-1:0] half_mask;
  logic [Bits-1:0] operand_high;
  logic [Fold1Bits-1:0] fold1_low;
  logic [Fold1Bits-1:0] fold1_terms[4];
  logic [Fold1Bits-1:0] fold1;
  logic [Fold2Bits-1:0] fold2;
  logic [Fold2Bits-1:0] stage;

  // First fold, taken on the operand before spreading. Shifting the spread
  // value right by s is shifting the operand right by s/2 and spreading it,
  // one position lower when s is odd, so these shifters are half as wide.
  always_comb begin
    for (int i = 0; i < LowBits; i++) begin
      half_mask[i] = low_mask_i[2*i];
    end
  end

  assign operand_high = operand_i & ~Bits'(half_mask);

  always_comb begin
    fold1_low = '0;
    for (int i = 0; i < LowBits; i++) begin
      fold1_low[2*i] = operand_i[i] & half_mask[i];
    end
  end

  for (genvar t = 0; t < 4; t++) begin : g_fold1_term
    logic [HalfBits-1:0] shifted;

    assign shifted = HalfBits'(operand_high >> shift_i[t][DegreeBits-1:1]);

    always_comb begin
      fold1_terms[t] = '0;
      for (int j = 0; j < HalfBits; j++) begin
        if (shift_i[t][0]) begin
          if (j + 1 < HalfBits) begin
            fold1_terms[t][2*j+1] = term_enable_i[t] & shifted[j+1];
          end
        end else begin
          fold1_terms[t][2*j] = term_enable_i[t] & shifted[j];
        end
      end
    end
  end

  assign fold1 = fold1_low ^ fold1_terms[0] ^ fold1_terms[1] ^ fold1_terms[2] ^ fold1_terms[3];

  // Second fold, then the stage register
  ipk_alu_fold #(
      .InBits  (Fold1Bits),
      .OutBits (Fold2Bits),
      .MaskBits(Bits)
  ) u_fold2 (
      .value_i      (fold1),
      .low_mask_i   (low_mask_i),
      .shift_i      (shift_i),
      .term_enable_i(term_enable_i),
      .value_o      (fold2)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage <= '0;
    end else if (zeroize_i) begin
      stage <= '0;
    end else if (load_i) begin
      stage <= fold2;
    end
  end

  // Second stage. After two folds the part above x^m has fewer than
  // HighBits bits, so the last fold shifts only that part.
  ipk_alu_fold_narrow #(
      .InBits  (Fold2Bits),
      .HighBits(HighBits),
      .OutBits (Bits),
      .MaskBits(Bits)
  ) u_fold3 (
      .value_i      (stage),
      .low_mask_i   (low_mask_i),
      .degree_i     (shift_i[0]),
      .term_degree_i(term_degree_i),
      .term_enable_i(term_enable_i),
      .value_o      (square_o)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({load_i, zeroize_i}))
  else $error("unknown squarer control");

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> term_enable_i[0] && term_enable_i[3])
  else $error("square before the shift controls were decoded");
`endif

endmodule
