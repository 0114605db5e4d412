// Original and row-22 mutant of ipk_proto_scalar behind one curve set-up, every output compared
module ipk_proto_scalar_miter
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Curve set-up, the only driver of the set-up bus in ipk_proto
    input logic        setup_start_i,
    input logic        setup_abort_i,
    input word_count_t words_p_i,
    input word_count_t words_n_i,
    input curve_mode_t mode_i,
    input logic        loaded_i,
    input word_t       header_i,
    input word_t       seed_i,
    input word_t       ram_rdata_i,
    input word_t       rom_word_i,
    input logic        mul_cfg_busy_i,
    input logic        alu_cfg_busy_i,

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

  logic cfg_valid;
  cfg_wr_t cfg;

  ipk_proto_setup u_setup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (setup_start_i),
      .abort_i        (setup_abort_i),
      .words_p_i      (words_p_i),
      .words_n_i      (words_n_i),
      .mode_i         (mode_i),
      .loaded_i       (loaded_i),
      .header_i       (header_i),
      .seed_i         (seed_i),
      .done_o         (),
      .mismatch_o     (),
      .invalid_o      (),
      .field_mode_o   (),
      .a_minus_3_o    (),
      .compare_bound_o(),
      .bits_p_o       (),
      .bits_n_o       (),
      .parity_error_o (),
      .ram_valid_o    (),
      .ram_addr_o     (),
      .ram_rdata_i    (ram_rdata_i),
      .rom_item_o     (),
      .rom_word_o     (),
      .rom_word_i     (rom_word_i),
      .rf_wr_valid_o  (),
      .rf_wr_o        (),
      .cfg_valid_o    (cfg_valid),
      .cfg_o          (cfg),
      .mul_cfg_busy_i (mul_cfg_busy_i),
      .alu_cfg_busy_i (alu_cfg_busy_i)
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
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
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
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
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

  // Invariants that make the equality inductive. Every flop but borrow_p_q is equal, and the
  // two borrows differ only while the set-up is not about to send a word of p above word 0.
  // The set-up sends p from word 0 upwards, and word 0 does not read the borrow.
  logic state_equal;
  logic setup_p_high;

  assign state_equal = u_gold.ctrl_q == u_gate.ctrl_q && u_gold.parity_q == u_gate.parity_q &&
      u_gold.share0_q == u_gate.share0_q && u_gold.share1_q == u_gate.share1_q &&
      u_gold.exponent_p_q == u_gate.exponent_p_q && u_gold.exponent_n_q == u_gate.exponent_n_q &&
      u_gold.exponent_p_parity_q == u_gate.exponent_p_parity_q &&
      u_gold.exponent_n_parity_q == u_gate.exponent_n_parity_q &&
      u_gold.borrow_n_q == u_gate.borrow_n_q && u_gold.rsp_q == u_gate.rsp_q &&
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

  // SetupConfig is state 1 and ConfigP is phase 1 of ipk_proto_setup
  assign setup_p_high = u_setup.setup_q.state == 3'd1 && u_setup.config_phase == 3'd1 &&
      u_setup.config_word != '0;

  always_comb begin
    if (!start) begin
      assert (state_equal);
      assert (u_gold.borrow_p_q == u_gate.borrow_p_q || !setup_p_high);
    end
  end

  // Reach check, a word of p above word 0 that reads the borrow
  always_comb begin
    if (!start) begin
      cover (rst_ni && cfg_valid && cfg.sel == CfgModP && cfg.index == word_count_t'(1));
    end
  end

endmodule
