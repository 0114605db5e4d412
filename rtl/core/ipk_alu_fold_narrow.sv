// High parts of the second and third folds of a binary square for one middle
// term x^k of the polynomial, taken directly from the operand's upper half.
// With d = m - k the second fold's high part holds the first fold's high part
// shifted down by d, and the third fold's holds it shifted down by 2 d.
module ipk_alu_fold_narrow
  import ipk_pkg::*;
#(
    parameter int unsigned UpperBits  = 288,
    parameter int unsigned SecondBits = 383,
    parameter int unsigned ThirdBits  = 191
) (
    input  logic    [ UpperBits-1:0] upper_i,
    input  logic                     odd_m_i,
    input  degree_t                  gap_i,
    input  logic                     enable_i,
    output logic    [SecondBits-1:0] second_o,
    output logic    [ ThirdBits-1:0] third_o
);

  localparam int unsigned SecondHalfBits = (SecondBits + 1) / 2;
  localparam int unsigned ThirdHalfBits = (ThirdBits + 1) / 2;

  logic [SecondHalfBits-1:0] second_half;
  logic [ ThirdHalfBits-1:0] third_half;
  logic                      second_odd;

  // The first fold's high part is the spread upper half, one position up
  // when m is odd. Shifting it down by an odd amount moves it to the other
  // parity, and one step of the shift is lost when m is even and d odd.
  assign second_half = SecondHalfBits'((upper_i >> gap_i[DegreeBits-1:1]) >> (gap_i[0] & ~odd_m_i));
  assign second_odd = gap_i[0] ^ odd_m_i;
  assign third_half = ThirdHalfBits'(upper_i >> gap_i);

  always_comb begin
    second_o = '0;
    for (int i = 0; i < SecondHalfBits; i++) begin
      if (2 * i + 1 < SecondBits) begin
        second_o[2*i+1] = enable_i & second_odd & second_half[i];
      end
      second_o[2*i] = enable_i & ~second_odd & second_half[i];
    end
  end

  always_comb begin
    third_o = '0;
    for (int i = 0; i < ThirdHalfBits; i++) begin
      if (2 * i + 1 < ThirdBits) begin
        third_o[2*i+1] = enable_i & odd_m_i & third_half[i];
      end
      third_o[2*i] = enable_i & ~odd_m_i & third_half[i];
    end
  end

endmodule
