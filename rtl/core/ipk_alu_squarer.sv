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
    input  logic    [     3:0] term_enable_i,
    output logic    [Bits-1:0] square_o
);

  // Degree bounds after each fold, taken at m = Bits with the smallest
  // m - k3 that the fast-path rule allows (3 (m - k3) >= m - 1)
  localparam int unsigned MinGap = (Bits + 1) / 3;
  localparam int unsigned SpreadBits = 2 * Bits - 1;
  localparam int unsigned Fold1Bits = SpreadBits - MinGap;
  localparam int unsigned Fold2Bits = Fold1Bits - MinGap;

  logic [SpreadBits-1:0] spread;
  logic [ Fold1Bits-1:0] fold1;
  logic [ Fold2Bits-1:0] fold2;
  logic [ Fold2Bits-1:0] stage;

  // Spread
  always_comb begin
    spread = '0;
    for (int i = 0; i < Bits; i++) begin
      spread[2*i] = operand_i[i];
    end
  end

  // First stage
  ipk_alu_fold #(
      .InBits  (SpreadBits),
      .OutBits (Fold1Bits),
      .MaskBits(Bits)
  ) u_fold1 (
      .value_i      (spread),
      .low_mask_i   (low_mask_i),
      .shift_i      (shift_i),
      .term_enable_i(term_enable_i),
      .value_o      (fold1)
  );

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

  // Second stage
  ipk_alu_fold #(
      .InBits  (Fold2Bits),
      .OutBits (Bits),
      .MaskBits(Bits)
  ) u_fold3 (
      .value_i      (stage),
      .low_mask_i   (low_mask_i),
      .shift_i      (shift_i),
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
