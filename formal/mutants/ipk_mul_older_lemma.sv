// Lemma on ipk_mul's issue arbiter: older is read only after it was written since the last zeroize
module ipk_mul_older_lemma (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic zeroize_i,
    input  logic accept_i,
    input  logic receiving_i,
    input  logic cand_valid_0_i,
    input  logic cand_valid_1_i,
    input  logic cand_chain_0_i,
    input  logic cand_chain_1_i,
    input  logic cand_lead_0_i,
    input  logic cand_lead_1_i,
    output logic written_o,
    output logic older_read_o,
    output logic holds_o
);

  // Reset writes older, a zeroize does not, and the first beat of the next product does
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_o <= 1'b1;
    end else if (zeroize_i) begin
      written_o <= 1'b0;
    end else if (accept_i && !receiving_i) begin
      written_o <= 1'b1;
    end
  end

  // The arbiter takes its pick from older only when both candidates are alike in lead and chain
  assign older_read_o = cand_valid_0_i && cand_valid_1_i && cand_lead_0_i == cand_lead_1_i &&
      cand_chain_0_i == cand_chain_1_i;
  assign holds_o = !older_read_o || written_o;

endmodule
