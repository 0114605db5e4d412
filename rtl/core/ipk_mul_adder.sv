// Kogge-Stone adder, so that the carry path stays logarithmic whatever the
// mapping does with a plain add operator
module ipk_mul_adder #(
    parameter int unsigned Width = 64
) (
    input  logic [Width-1:0] a_i,
    input  logic [Width-1:0] b_i,
    input  logic             carry_i,
    output logic [Width-1:0] sum_o
);

  localparam int unsigned Levels = $clog2(Width);

  logic [Width-1:0] group_generate;
  logic [Width-1:0] group_propagate;
  logic [Width-1:0] carry;

  // Each level doubles the span of every group. The carry in joins bit 0,
  // so a group that reaches bit 0 never propagates, and bits shifted in from
  // below are zero.
  always_comb begin
    group_generate = a_i & b_i;
    group_propagate = a_i ^ b_i;
    group_generate[0] = (a_i[0] & b_i[0]) | ((a_i[0] ^ b_i[0]) & carry_i);
    group_propagate[0] = 1'b0;
    for (int unsigned level = 0; level < Levels; level++) begin
      group_generate  = group_generate | (group_propagate & (group_generate << (1 << level)));
      group_propagate = group_propagate & (group_propagate << (1 << level));
    end
    carry = {group_generate[Width-2:0], carry_i};
    sum_o = a_i ^ b_i ^ carry;
  end

endmodule
