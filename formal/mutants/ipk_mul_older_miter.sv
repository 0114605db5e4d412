// Original and row-15 mutant of ipk_mul side by side, every output compared
module ipk_mul_older_miter
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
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

  typedef struct packed {
    logic     cfg_busy;
    logic     req_ready;
    logic     rsp_valid;
    mul_rsp_t rsp;
    logic     row_issue;
    logic     row_dummy;
  } observed_t;

  observed_t gold;
  observed_t gate;

  ipk_mul_gold u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_i      (cfg_i),
      .cfg_busy_o (gold.cfg_busy),
      .req_valid_i(req_valid_i),
      .req_ready_o(gold.req_ready),
      .req_i      (req_i),
      .rsp_valid_o(gold.rsp_valid),
      .rsp_o      (gold.rsp),
      .secret_i   (secret_i),
      .zeroize_i  (zeroize_i),
      .row_issue_o(gold.row_issue),
      .row_dummy_o(gold.row_dummy)
  );

  ipk_mul_gate u_gate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_i      (cfg_i),
      .cfg_busy_o (gate.cfg_busy),
      .req_valid_i(req_valid_i),
      .req_ready_o(gate.req_ready),
      .req_i      (req_i),
      .rsp_valid_o(gate.rsp_valid),
      .rsp_o      (gate.rsp),
      .secret_i   (secret_i),
      .zeroize_i  (zeroize_i),
      .row_issue_o(gate.row_issue),
      .row_dummy_o(gate.row_dummy)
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

  // Cut blocks. ipk_mul_older_cut.ys gives set-up, dummy generator, row, accumulator and output
  // stage free outputs in each copy. Their inputs must be equal in both copies in every cycle,
  // and while they are, the real blocks give equal outputs, so the outputs are assumed equal.
  logic box_inputs_equal;
  logic box_outputs_equal;

  always_comb begin
    box_inputs_equal = u_gold.first_start == u_gate.first_start &&
        u_gold.incoming.carryless == u_gate.incoming.carryless &&
        u_gold.first_valid[1] == u_gate.first_valid[1] && u_gold.first_word == u_gate.first_word &&
        u_gold.first_inverse[1] == u_gate.first_inverse[1] &&
        u_gold.first_carryless[1] == u_gate.first_carryless[1] &&
        u_gold.seed_valid == u_gate.seed_valid && u_gold.seed == u_gate.seed &&
        u_gold.issue_valid == u_gate.issue_valid && u_gold.issue_tag == u_gate.issue_tag &&
        u_gold.issue_digit == u_gate.issue_digit && u_gold.issue_chunk == u_gate.issue_chunk &&
        u_gold.issue_lookahead_a == u_gate.issue_lookahead_a &&
        u_gold.issue_lookahead_b == u_gate.issue_lookahead_b &&
        u_gold.acc_valid == u_gate.acc_valid && u_gold.row_tag == u_gate.row_tag &&
        u_gold.row_sum == u_gate.row_sum && u_gold.row_carry == u_gate.row_carry &&
        u_gold.row_lookahead == u_gate.row_lookahead &&
        u_gold.row_inverse == u_gate.row_inverse && u_gold.mode.m == u_gate.mode.m &&
        u_gold.drain_valid == u_gate.drain_valid && u_gold.drain_tag == u_gate.drain_tag &&
        u_gold.acc_sum[u_gold.drain_tag.context_id] == u_gate.acc_sum[u_gate.drain_tag.context_id] &&
        u_gold.acc_carry[u_gold.drain_tag.context_id] ==
        u_gate.acc_carry[u_gate.drain_tag.context_id] &&
        u_gold.acc_carry_in[u_gold.drain_tag.context_id] ==
        u_gate.acc_carry_in[u_gate.drain_tag.context_id] &&
        u_gold.field_modulus == u_gate.field_modulus &&
        u_gold.order_modulus == u_gate.order_modulus;

    box_outputs_equal = u_gold.first_word_tree == u_gate.first_word_tree &&
        u_gold.first_quotient_tree == u_gate.first_quotient_tree &&
        u_gold.setup_busy == u_gate.setup_busy && u_gold.mode == u_gate.mode &&
        u_gold.field_modulus == u_gate.field_modulus &&
        u_gold.order_modulus == u_gate.order_modulus && u_gold.derived == u_gate.derived &&
        u_gold.seed_valid == u_gate.seed_valid && u_gold.seed == u_gate.seed &&
        u_gold.dummy_digit == u_gate.dummy_digit && u_gold.dummy_chunk == u_gate.dummy_chunk &&
        u_gold.row_valid == u_gate.row_valid && u_gold.row_tag == u_gate.row_tag &&
        u_gold.row_sum == u_gate.row_sum && u_gold.row_carry == u_gate.row_carry &&
        u_gold.row_lookahead == u_gate.row_lookahead && gold.rsp_valid == gate.rsp_valid &&
        gold.rsp == gate.rsp;
    for (int unsigned s = 0; s < InflightRows; s++) begin
      box_outputs_equal &= u_gold.inflight_valid[s] == u_gate.inflight_valid[s] &&
          u_gold.inflight_tag[s] == u_gate.inflight_tag[s];
    end
    for (int unsigned x = 0; x < NumContexts; x++) begin
      box_outputs_equal &= u_gold.acc_sum[x] == u_gate.acc_sum[x] &&
          u_gold.acc_carry[x] == u_gate.acc_carry[x] &&
          u_gold.acc_carry_in[x] == u_gate.acc_carry_in[x] &&
          u_gold.acc_quotient[x] == u_gate.acc_quotient[x] &&
          u_gold.acc_high[x] == u_gate.acc_high[x] && u_gold.emit_done[x] == u_gate.emit_done[x];
    end
  end

  always_comb begin
    assume (box_outputs_equal);
    assert (box_inputs_equal);
  end

  // State of both copies. Flops without reset start equal, which the reset flops do anyway.
  logic control_equal;
  logic data_equal;

  always_comb begin
    control_equal = u_gold.running == u_gate.running &&
        u_gold.receiving == u_gate.receiving &&
        u_gold.receive_context == u_gate.receive_context &&
        u_gold.drain_valid == u_gate.drain_valid;
    data_equal = u_gold.first_word == u_gate.first_word && u_gold.drain_tag == u_gate.drain_tag;
    for (int unsigned i = 0; i < 3; i++) begin
      control_equal &= u_gold.first_valid[i] == u_gate.first_valid[i] &&
          u_gold.first_context[i] == u_gate.first_context[i];
      data_equal &= u_gold.first_carryless[i] == u_gate.first_carryless[i];
    end
    for (int unsigned i = 0; i < 2; i++) begin
      data_equal &= u_gold.first_inverse[i] == u_gate.first_inverse[i];
    end
    control_equal &= u_gold.g_context[0].u_ctx.state == u_gate.g_context[0].u_ctx.state &&
        u_gold.g_context[0].u_ctx.beats == u_gate.g_context[0].u_ctx.beats &&
        u_gold.g_context[0].u_ctx.digit == u_gate.g_context[0].u_ctx.digit &&
        u_gold.g_context[0].u_ctx.chunk == u_gate.g_context[0].u_ctx.chunk &&
        u_gold.g_context[0].u_ctx.draining == u_gate.g_context[0].u_ctx.draining &&
        u_gold.g_context[0].u_ctx.first_ready == u_gate.g_context[0].u_ctx.first_ready &&
        u_gold.g_context[0].u_ctx.lead == u_gate.g_context[0].u_ctx.lead &&
        u_gold.g_context[1].u_ctx.state == u_gate.g_context[1].u_ctx.state &&
        u_gold.g_context[1].u_ctx.beats == u_gate.g_context[1].u_ctx.beats &&
        u_gold.g_context[1].u_ctx.digit == u_gate.g_context[1].u_ctx.digit &&
        u_gold.g_context[1].u_ctx.chunk == u_gate.g_context[1].u_ctx.chunk &&
        u_gold.g_context[1].u_ctx.draining == u_gate.g_context[1].u_ctx.draining &&
        u_gold.g_context[1].u_ctx.first_ready == u_gate.g_context[1].u_ctx.first_ready &&
        u_gold.g_context[1].u_ctx.lead == u_gate.g_context[1].u_ctx.lead;
    data_equal &= u_gold.g_context[0].u_ctx.product == u_gate.g_context[0].u_ctx.product &&
        u_gold.g_context[0].u_ctx.operand_a == u_gate.g_context[0].u_ctx.operand_a &&
        u_gold.g_context[0].u_ctx.operand_b == u_gate.g_context[0].u_ctx.operand_b &&
        u_gold.g_context[0].u_ctx.held_digit == u_gate.g_context[0].u_ctx.held_digit &&
        u_gold.g_context[0].u_ctx.first_quotient == u_gate.g_context[0].u_ctx.first_quotient &&
        u_gold.g_context[1].u_ctx.product == u_gate.g_context[1].u_ctx.product &&
        u_gold.g_context[1].u_ctx.operand_a == u_gate.g_context[1].u_ctx.operand_a &&
        u_gold.g_context[1].u_ctx.operand_b == u_gate.g_context[1].u_ctx.operand_b &&
        u_gold.g_context[1].u_ctx.held_digit == u_gate.g_context[1].u_ctx.held_digit &&
        u_gold.g_context[1].u_ctx.first_quotient == u_gate.g_context[1].u_ctx.first_quotient;
  end

  always_comb begin
    if (start) begin
      assume (data_equal);
    end else begin
      assert (control_equal);
      assert (data_equal);
    end
  end

  // older of the two copies. Reset writes it alike and a zeroize does not, and the first beat
  // of the next product writes it alike again. The arbiter reads older only after such a write:
  // the lemma that mul_older.sby proves on the original design, taken here as an assumption.
  logic written;
  logic older_read;
  logic holds;

  ipk_mul_older_lemma u_lemma (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .zeroize_i     (zeroize_i),
      .accept_i      (u_gold.accept),
      .receiving_i   (u_gold.receiving),
      .cand_valid_0_i(u_gold.cand_valid[0]),
      .cand_valid_1_i(u_gold.cand_valid[1]),
      .cand_chain_0_i(u_gold.cand_chain[0]),
      .cand_chain_1_i(u_gold.cand_chain[1]),
      .cand_lead_0_i (u_gold.cand_lead[0]),
      .cand_lead_1_i (u_gold.cand_lead[1]),
      .written_o     (written),
      .older_read_o  (older_read),
      .holds_o       (holds)
  );

  always_comb begin
    if (!start) begin
      assume (holds);
      assert (u_gold.older == u_gate.older || !written);
      assert (gold == gate);
    end
  end

  // Reach check, an arbiter read of older after a zeroize
  logic zeroized;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroized <= 1'b0;
    end else if (zeroize_i) begin
      zeroized <= 1'b1;
    end
  end

  always_comb begin
    if (!start) begin
      cover (older_read && zeroized && rst_ni);
    end
  end

endmodule
