// ALU with its result beat as the core sees it, data only while rsp_valid_o
module ipk_alu_observed
  import ipk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       cfg_valid_i,
    input  cfg_wr_t    cfg_i,
    output logic       cfg_busy_o,
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  alu_req_t   req_i,
    output logic       rsp_valid_o,
    output alu_rsp_t   rsp_o,
    output logic       flags_valid_o,
    output alu_flags_t flags_o,
    input  logic       zeroize_i
);

  alu_rsp_t rsp;

  ipk_alu u_alu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid_i),
      .cfg_i        (cfg_i),
      .cfg_busy_o   (cfg_busy_o),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req_i),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp),
      .flags_valid_o(flags_valid_o),
      .flags_o      (flags_o),
      .zeroize_i    (zeroize_i)
  );

  assign rsp_o = rsp_valid_o ? rsp : '0;

endmodule
