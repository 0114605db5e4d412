// Original and row-40 mutant of ipk_proto_scalar with a free set-up bus, every output compared
module ipk_proto_scalar_stage_miter
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Set-up bus
    input logic    cfg_valid_i,
    input cfg_wr_t cfg_i,

    // Scalar register
    input logic                              clear_i,
    input logic                              load_valid_i,
    input logic                              load_public_i,
    input logic                              load_bank_i,
    input logic                              load_cofactor_i,
    input logic        [ScalarChunkBits-1:0] load_chunk_i,
    input chunk_t                            load_data_i,
    input chunk_t                            load_mask_i,
    input logic                              blind_start_i,
    input logic                              rand_valid_i,
    input rng_rsp_t                          rand_i,
    input scalar_req_t                       scalar_req_i
);

  typedef struct packed {
    logic        rand_ready;
    logic        blind_busy;
    loop_count_t slots;
    logic        parity_error;
    logic        range_invalid;
    scalar_rsp_t scalar_rsp;
  } observed_t;

  observed_t gold;
  observed_t gate;

  ipk_proto_scalar_gold u_gold (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .cfg_valid_i    (cfg_valid_i),
      .cfg_i          (cfg_i),
      .load_valid_i   (load_valid_i),
      .load_public_i  (load_public_i),
      .load_bank_i    (load_bank_i),
      .load_cofactor_i(load_cofactor_i),
      .load_chunk_i   (load_chunk_i),
      .load_data_i    (load_data_i),
      .load_mask_i    (load_mask_i),
      .blind_start_i  (blind_start_i),
      .rand_valid_i   (rand_valid_i),
      .rand_ready_o   (gold.rand_ready),
      .rand_i         (rand_i),
      .blind_busy_o   (gold.blind_busy),
      .slots_o        (gold.slots),
      .parity_error_o (gold.parity_error),
      .range_invalid_o(gold.range_invalid),
      .scalar_req_i   (scalar_req_i),
      .scalar_rsp_o   (gold.scalar_rsp)
  );

  ipk_proto_scalar_gate u_gate (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear_i),
      .cfg_valid_i    (cfg_valid_i),
      .cfg_i          (cfg_i),
      .load_valid_i   (load_valid_i),
      .load_public_i  (load_public_i),
      .load_bank_i    (load_bank_i),
      .load_cofactor_i(load_cofactor_i),
      .load_chunk_i   (load_chunk_i),
      .load_data_i    (load_data_i),
      .load_mask_i    (load_mask_i),
      .blind_start_i  (blind_start_i),
      .rand_valid_i   (rand_valid_i),
      .rand_ready_o   (gate.rand_ready),
      .rand_i         (rand_i),
      .blind_busy_o   (gate.blind_busy),
      .slots_o        (gate.slots),
      .parity_error_o (gate.parity_error),
      .range_invalid_o(gate.range_invalid),
      .scalar_req_i   (scalar_req_i),
      .scalar_rsp_o   (gate.scalar_rsp)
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

  always_comb begin
    assert (gold == gate);
  end

  // Invariants that make the equality inductive. Every flop but stage_word_q is equal, and the
  // two stage words are equal whenever a stage flag says that the next cycle writes one into
  // an exponent. Every cycle that sets a stage flag also writes the stage word.
  logic state_equal;
  logic stage_read;

  assign state_equal = u_gold.ctrl_q == u_gate.ctrl_q && u_gold.parity_q == u_gate.parity_q &&
      u_gold.share0_q == u_gate.share0_q && u_gold.share1_q == u_gate.share1_q &&
      u_gold.exponent_p_q == u_gate.exponent_p_q && u_gold.exponent_n_q == u_gate.exponent_n_q &&
      u_gold.exponent_p_parity_q == u_gate.exponent_p_parity_q &&
      u_gold.exponent_n_parity_q == u_gate.exponent_n_parity_q &&
      u_gold.borrow_p_q == u_gate.borrow_p_q && u_gold.borrow_n_q == u_gate.borrow_n_q &&
      u_gold.stage_p_q == u_gate.stage_p_q && u_gold.stage_n_q == u_gate.stage_n_q &&
      u_gold.stage_index_q == u_gate.stage_index_q && u_gold.rsp_q == u_gate.rsp_q &&
      u_gold.blind_q == u_gate.blind_q && u_gold.cofactor_q == u_gate.cofactor_q &&
      u_gold.shift_q == u_gate.shift_q && u_gold.carry_q == u_gate.carry_q &&
      u_gold.order_carry_q == u_gate.order_carry_q &&
      u_gold.product_bits_q == u_gate.product_bits_q &&
      u_gold.offset_q == u_gate.offset_q && u_gold.offset_shift_q == u_gate.offset_shift_q &&
      u_gold.carry_share_q == u_gate.carry_share_q && u_gold.fresh_q == u_gate.fresh_q &&
      u_gold.sum_carry_q == u_gate.sum_carry_q && u_gold.order_q == u_gate.order_q &&
      u_gold.key0_q == u_gate.key0_q && u_gold.key1_q == u_gate.key1_q &&
      u_gold.order_borrow_q == u_gate.order_borrow_q && u_gold.nonzero_q == u_gate.nonzero_q &&
      u_gold.final_borrow_q == u_gate.final_borrow_q &&
      u_gold.final_nonzero_q == u_gate.final_nonzero_q &&
      u_gold.sum_cross_q == u_gate.sum_cross_q &&
      u_gold.sum_carry_cross_q == u_gate.sum_carry_cross_q &&
      u_gold.carry_cross_q == u_gate.carry_cross_q &&
      u_gold.borrow_cross_q == u_gate.borrow_cross_q &&
      u_gold.nonzero_cross_q == u_gate.nonzero_cross_q;

  assign stage_read = u_gold.stage_p_q || u_gold.stage_n_q;

  always_comb begin
    if (!start) begin
      assert (state_equal);
      assert (u_gold.stage_word_q == u_gate.stage_word_q || !stage_read);
    end
  end

  // Reach check, the two stage words differ after a reset or a clear
  always_comb begin
    if (!start) begin
      cover (rst_ni && u_gold.stage_word_q != u_gate.stage_word_q);
    end
  end

endmodule
