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

  // Reset writes older in both designs, a zeroize does not
  logic written;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written <= 1'b1;
    end else if (zeroize_i) begin
      written <= 1'b0;
    end else if (u_mul.accept && !u_mul.receiving) begin
      written <= 1'b1;
    end
  end

  // The issue arbiter takes pick from older only in this case
  logic older_read;

  assign older_read = u_mul.cand_valid[0] && u_mul.cand_valid[1] &&
      u_mul.cand_chain[0] == u_mul.cand_chain[1];

  always_comb begin
    if (!start) begin
      assert (!older_read || written);
    end
  end

endmodule
