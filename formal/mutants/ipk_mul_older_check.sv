// Arbiter reads of older happen only after older was written since the last zeroize
module ipk_mul_older_check
  import ipk_pkg::*;
(
    input logic     clk_i,
    input logic     rst_ni,
    input logic     cfg_valid_i,
    input cfg_wr_t  cfg_i,
    input logic     req_valid_i,
    input mul_req_t req_i,
    input logic     secret_i,
    input logic     zeroize_i
);

  ipk_mul u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_i      (cfg_i),
      .cfg_busy_o (),
      .req_valid_i(req_valid_i),
      .req_ready_o(),
      .req_i      (req_i),
      .rsp_valid_o(),
      .rsp_o      (),
      .secret_i   (secret_i),
      .zeroize_i  (zeroize_i),
      .row_issue_o(),
      .row_dummy_o()
  );

  // Start in reset
  logic start = 1'b1;

  always_ff @(posedge clk_i) begin
    start <= 1'b0;
  end

  always_comb begin
    if (start) begin
      assume (!rst_ni);
    end
  end

  logic holds;

  ipk_mul_older_lemma u_lemma (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .zeroize_i     (zeroize_i),
      .accept_i      (u_mul.accept),
      .receiving_i   (u_mul.receiving),
      .cand_valid_0_i(u_mul.cand_valid[0]),
      .cand_valid_1_i(u_mul.cand_valid[1]),
      .cand_chain_0_i(u_mul.cand_chain[0]),
      .cand_chain_1_i(u_mul.cand_chain[1]),
      .cand_lead_0_i (u_mul.cand_lead[0]),
      .cand_lead_1_i (u_mul.cand_lead[1]),
      .written_o     (),
      .older_read_o  (),
      .holds_o       (holds)
  );

  always_comb begin
    if (!start) begin
      assert (holds);
    end
  end

endmodule
