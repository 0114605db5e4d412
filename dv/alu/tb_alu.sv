// ALU harness top: flat ports for the C++ testbench
module tb_alu
  import ipk_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               zeroize_i,
    input  logic               cfg_valid_i,
    input  logic         [3:0] cfg_sel_i,
    input  word_count_t        cfg_index_i,
    input  word_t              cfg_data_i,
    input  logic         [1:0] mode_field_i,
    input  word_count_t        mode_words_p_i,
    input  word_count_t        mode_words_n_i,
    input  degree_t            mode_m_i,
    input  degree_t            mode_k1_i,
    input  degree_t            mode_k2_i,
    input  degree_t            mode_k3_i,
    input  logic               mode_pentanomial_i,
    output logic               cfg_busy_o,
    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  logic         [3:0] req_op_i,
    input  logic               req_mod_sel_i,
    input  rf_addr_t           req_dst_i,
    input  rf_addr_t           req_dst2_i,
    input  chunk_index_t       req_chunk_i,
    input  logic               req_last_i,
    input  logic               req_share0_i,
    input  logic               req_share1_i,
    input  chunk_t             req_a_i,
    input  chunk_t             req_b_i,
    output logic               rsp_valid_o,
    output rf_addr_t           rsp_dst_o,
    output chunk_index_t       rsp_chunk_o,
    output logic               rsp_last_o,
    output chunk_t             rsp_data_o,
    output logic               flags_valid_o,
    output logic               flags_equal_o,
    output logic               flags_less_o,
    output logic               flags_a_zero_o,
    output logic               data_clear_o
);

  cfg_wr_t cfg;
  curve_mode_t mode;
  alu_req_t req;
  alu_rsp_t rsp;
  alu_flags_t flags;

  assign mode = '{
          field_mode: field_mode_e'(mode_field_i),
          words_p: mode_words_p_i,
          words_n: mode_words_n_i,
          m: mode_m_i,
          k1: mode_k1_i,
          k2: mode_k2_i,
          k3: mode_k3_i,
          pentanomial: mode_pentanomial_i,
          edwards: 1'b0
      };

  assign cfg = '{
          sel: cfg_sel_e'(cfg_sel_i),
          index: cfg_index_i,
          data: (cfg_sel_e'(cfg_sel_i) == CfgMode) ? word_t'(mode) : cfg_data_i
      };

  assign req = '{
          op: alu_op_e'(req_op_i),
          mod_sel: mod_sel_e'(req_mod_sel_i),
          dst: req_dst_i,
          dst2: req_dst2_i,
          chunk: req_chunk_i,
          last: req_last_i,
          share0: req_share0_i,
          share1: req_share1_i,
          a: req_a_i,
          b: req_b_i
      };

  ipk_alu dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid_i),
      .cfg_i        (cfg),
      .cfg_busy_o   (cfg_busy_o),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (req_ready_o),
      .req_i        (req),
      .rsp_valid_o  (rsp_valid_o),
      .rsp_o        (rsp),
      .flags_valid_o(flags_valid_o),
      .flags_o      (flags),
      .zeroize_i    (zeroize_i)
  );

  assign rsp_dst_o = rsp.dst;
  assign rsp_chunk_o = rsp.chunk;
  assign rsp_last_o = rsp.last;
  assign rsp_data_o = rsp.data;
  assign flags_equal_o = flags.equal;
  assign flags_less_o = flags.less;
  assign flags_a_zero_o = flags.a_zero;

  // Every data register of the ALU reads zero, for the zeroize checks
  assign data_clear_o = (dut.work0 == '0) && (dut.work1 == '0) && (dut.u_squarer.stage == '0)
      && !dut.carry_primary_q && !dut.carry_secondary_q && !dut.equal_run && !dut.zero_run
      && (dut.flags_o == '0) && !dut.out_use_work1;

endmodule
