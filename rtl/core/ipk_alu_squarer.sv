// Squaring in GF(2^m) for the fast-path polynomials. We form the quotient of
// the spread operand by f(x) directly, as the sum of the high parts that three
// folds would extract, so every shifter works on the operand's upper half
// and no fold waits for the one before it. The quotient and the low half of
// the operand are registered, and in the following cycles the quotient is
// multiplied by the low terms of f(x) and added back while the result chunks
// are read out.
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

  // Widths at m = Bits with the smallest m - k3 that the fast-path rule
  // allows (3 (m - k3) >= m - 1). The first fold's high part has degree at
  // most m - 2, the second's at most k3 - 2 and the third's at most
  // 2 k3 - m - 2.
  localparam int unsigned MinGap = (Bits + 1) / 3;
  localparam int unsigned HalfBits = (Bits + 1) / 2;
  localparam int unsigned QuotientBits = Bits - 1;
  localparam int unsigned SecondBits = Bits - MinGap - 1;
  localparam int unsigned ThirdBits = Bits - 2 * MinGap - 1;
  localparam int unsigned TermShiftBits = $clog2(Bits - MinGap + 1);

  logic                             odd_m;
  logic [             HalfBits-1:0] upper;
  logic [         QuotientBits-1:0] first;
  logic [           SecondBits-1:0] second         [1:3];
  logic [            ThirdBits-1:0] third          [1:3];
  logic [         QuotientBits-1:0] quotient;
  logic [             HalfBits-1:0] low;
  logic [         QuotientBits-1:0] stage_quotient;
  logic [HalfBits+QuotientBits-1:0] stage;

  // First high part: the spread operand shifted down by m, which is the
  // upper half shifted down by ceil(m/2) and spread, one position up when m
  // is odd
  assign odd_m = shift_i[0][0];
  assign upper = HalfBits'((operand_i >> shift_i[0][DegreeBits-1:1]) >> odd_m);

  always_comb begin
    first = '0;
    for (int i = 0; i < HalfBits; i++) begin
      if (2 * i + 1 < QuotientBits) begin
        first[2*i+1] = odd_m & upper[i];
      end
      first[2*i] = ~odd_m & upper[i];
    end
  end

  // Second and third high parts, per middle term
  for (genvar t = 1; t < 4; t++) begin : g_term
    ipk_alu_fold_narrow #(
        .UpperBits (HalfBits),
        .SecondBits(SecondBits),
        .ThirdBits (ThirdBits)
    ) u_high (
        .upper_i (upper),
        .odd_m_i (odd_m),
        .gap_i   (shift_i[t]),
        .enable_i(term_enable_i[t]),
        .second_o(second[t]),
        .third_o (third[t])
    );
  end

  // The pairs of different terms in the third high part appear twice and
  // cancel, so only the squares of the single terms are left
  assign quotient = first
      ^ QuotientBits'(second[1]) ^ QuotientBits'(second[2]) ^ QuotientBits'(second[3])
      ^ QuotientBits'(third[1]) ^ QuotientBits'(third[2]) ^ QuotientBits'(third[3]);

  // Stage register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage <= '0;
    end else if (zeroize_i) begin
      stage <= '0;
    end else if (load_i) begin
      stage <= {operand_i[HalfBits-1:0], quotient};
    end
  end

  assign low = stage[QuotientBits+:HalfBits];
  assign stage_quotient = stage[QuotientBits-1:0];

  // Second stage
  ipk_alu_fold #(
      .Bits         (Bits),
      .LowBits      (HalfBits),
      .QuotientBits (QuotientBits),
      .TermShiftBits(TermShiftBits)
  ) u_fold (
      .low_i        (low),
      .quotient_i   (stage_quotient),
      .low_mask_i   (low_mask_i),
      .term_degree_i(term_degree_i[1:3]),
      .term_enable_i(term_enable_i),
      .value_o      (square_o)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({load_i, zeroize_i}))
  else $error("unknown squarer control");

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_i |-> term_enable_i[0] && term_enable_i[3])
  else $error("square before the shift controls were decoded");

  for (genvar t = 0; t < 4; t++) begin : g_degree_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     load_i |-> (t != 0 || term_degree_i[t] == '0)
                     && (term_degree_i[t] >> TermShiftBits) == '0)
    else $error("term degree %0d outside the squarer's range", t);
  end
`endif

endmodule
