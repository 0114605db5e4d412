// 4:2 carry-save step of the row trees. In carry-less mode both carry vectors are
// cleared, so the sum is the XOR of the four inputs. The step is a module of its own
// because the flow maps each module separately, and a whole row tree in one module
// kept technology mapping busy for over an hour.
module ipk_mul_compressor #(
    parameter int unsigned Width = 64
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic [Width-1:0] c_i,
    input  logic [Width-1:0] d_i,
    input  logic             carryless_i,
    output logic [Width-1:0] sum_o,
    output logic [Width-1:0] carry_o
);

  logic [Width-1:0] first_sum;
  logic [Width-1:0] first_carry;

  // First row
  always_comb begin
    first_sum   = a_i ^ b_i ^ c_i;
    first_carry = ((a_i & b_i) | (a_i & c_i) | (b_i & c_i)) << 1;
    if (carryless_i) begin
      first_carry = '0;
    end
  end

  // Second row
  always_comb begin
    sum_o   = first_sum ^ first_carry ^ d_i;
    carry_o = ((first_sum & first_carry) | (first_sum & d_i) | (first_carry & d_i)) << 1;
    if (carryless_i) begin
      carry_o = '0;
    end
  end

endmodule
