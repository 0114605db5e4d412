// Original and row-10 mutant of ipk_alu side by side, every output compared
module ipk_alu_square_miter
  import ipk_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input logic                                     cfg_valid_i,
    input cfg_wr_t                                  cfg_i,
    input logic                                     req_valid_i,
    input alu_req_t                                 req_i,
    input logic                                     zeroize_i,
    input logic     [IpkCfg.max_words*WordBits-1:0] square_i
);

  typedef struct packed {
    logic       cfg_busy;
    logic       req_ready;
    logic       rsp_valid;
    alu_rsp_t   rsp;
    logic       flags_valid;
    alu_flags_t flags;
  } observed_t;

  observed_t gold;
  observed_t gate;

  ipk_alu_gold u_gold (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid_i),
      .cfg_i        (cfg_i),
      .cfg_busy_o   (gold.cfg_busy),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (gold.req_ready),
      .req_i        (req_i),
      .rsp_valid_o  (gold.rsp_valid),
      .rsp_o        (gold.rsp),
      .flags_valid_o(gold.flags_valid),
      .flags_o      (gold.flags),
      .zeroize_i    (zeroize_i)
  );

  ipk_alu_gate u_gate (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid_i),
      .cfg_i        (cfg_i),
      .cfg_busy_o   (gate.cfg_busy),
      .req_valid_i  (req_valid_i),
      .req_ready_o  (gate.req_ready),
      .req_i        (req_i),
      .rsp_valid_o  (gate.rsp_valid),
      .rsp_o        (gate.rsp),
      .flags_valid_o(gate.flags_valid),
      .flags_o      (gate.flags),
      .zeroize_i    (zeroize_i)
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

  // Squarer as a shared black box. Both copies get the same square, which holds while they
  // send it the same loads and shift controls.
  always_comb begin
    assume (u_gold.square == square_i);
    assume (u_gate.square == square_i);
    assert (u_gold.square_operand == u_gate.square_operand);
    assert ((u_gold.accept_last && u_gold.op_square) == (u_gate.accept_last && u_gate.op_square));
    assert (u_gold.low_mask == u_gate.low_mask);
    assert (u_gold.shift == u_gate.shift);
    assert (u_gold.term_degree == u_gate.term_degree);
    assert (u_gold.term_enable == u_gate.term_enable);
  end

  // The result beat is compared only while it is valid
  always_comb begin
    assert (gold.cfg_busy == gate.cfg_busy);
    assert (gold.req_ready == gate.req_ready);
    assert (gold.rsp_valid == gate.rsp_valid);
    assert (!gold.rsp_valid || gold.rsp == gate.rsp);
    assert (gold.flags_valid == gate.flags_valid);
    assert (gold.flags == gate.flags);
  end

  // Invariants that make the equality inductive. Every register but out_square is equal, and
  // out_square is equal whenever out_remaining lets the result beat read it.
  always_comb begin
    assert (u_gold.u_setup.binary_o == u_gate.u_setup.binary_o);
    assert (u_gold.u_setup.chunks_min_o == u_gate.u_setup.chunks_min_o);
    assert (u_gold.u_setup.chunks_n_o == u_gate.u_setup.chunks_n_o);
    assert (u_gold.u_setup.chunks_p_o == u_gate.u_setup.chunks_p_o);
    assert (u_gold.u_setup.configured_o == u_gate.u_setup.configured_o);
    assert (u_gold.u_setup.decoding == u_gate.u_setup.decoding);
    assert (u_gold.u_setup.low_mask_o == u_gate.u_setup.low_mask_o);
    assert (u_gold.u_setup.mod_n_o == u_gate.u_setup.mod_n_o);
    assert (u_gold.u_setup.mod_p_o == u_gate.u_setup.mod_p_o);
    assert (u_gold.u_setup.mode == u_gate.u_setup.mode);
    assert (u_gold.u_setup.shift_o == u_gate.u_setup.shift_o);
    assert (u_gold.u_setup.term_degree_o == u_gate.u_setup.term_degree_o);
    assert (u_gold.u_setup.term_enable_o == u_gate.u_setup.term_enable_o);
    assert (u_gold.carry_primary_q == u_gate.carry_primary_q);
    assert (u_gold.carry_secondary_q == u_gate.carry_secondary_q);
    assert (u_gold.equal_run == u_gate.equal_run);
    assert (u_gold.zero_run == u_gate.zero_run);
    assert (u_gold.flags_o == u_gate.flags_o);
    assert (u_gold.flags_valid_o == u_gate.flags_valid_o);
    assert (u_gold.work0 == u_gate.work0);
    assert (u_gold.work1 == u_gate.work1);
    assert (u_gold.in_chunk == u_gate.in_chunk);
    assert (u_gold.out_chunk == u_gate.out_chunk);
    assert (u_gold.out_chunks == u_gate.out_chunks);
    assert (u_gold.out_dst == u_gate.out_dst);
    assert (u_gold.out_dst2 == u_gate.out_dst2);
    assert (u_gold.out_remaining == u_gate.out_remaining);
    assert (u_gold.out_second == u_gate.out_second);
    assert (u_gold.out_use_work1 == u_gate.out_use_work1);
    assert (u_gold.out_remaining == '0 || u_gold.out_square == u_gate.out_square);
  end

  // Cover the mutated flop differing once reset ends, so the two copies are not the same design
  always_comb begin
    cover (!start && rst_ni && u_gold.out_square != u_gate.out_square);
  end

endmodule
