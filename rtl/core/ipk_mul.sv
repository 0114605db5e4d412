// Dual-field Montgomery multiplier of one core.
// Products arrive as operand beats into one of two contexts, and each
// context offers the next row of its program. One row a cycle is issued into
// the four-stage row pipeline, rows of a lead product first, and the row's
// sum and carry are added into its context's accumulator. In secret mode a
// cycle with no real row issues a dummy row on generator operands, which no
// accumulator takes.
module ipk_mul
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type req_t = mul_req_t,
    parameter type rsp_t = mul_rsp_t,
    parameter type cfg_t = cfg_wr_t
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic cfg_valid_i,
    input  cfg_t cfg_i,
    output logic cfg_busy_o,
    input  logic req_valid_i,
    output logic req_ready_o,
    input  req_t req_i,
    output logic rsp_valid_o,
    output rsp_t rsp_o,
    input  logic secret_i,
    input  logic zeroize_i,
    output logic row_issue_o,
    output logic row_dummy_o
);

  // The datapath widths follow the package, so a different element size
  // must change the package too
  if (Cfg.max_words != MaxWords) begin : g_size_check
    $error("ipk_mul supports exactly MaxWords words");
  end

  // Set-up. The polynomial terms are read by the set-up block only.
  /* verilator lint_off UNUSEDSIGNAL */
  curve_mode_t mode;
  /* verilator lint_on UNUSEDSIGNAL */
  elem_t field_modulus;
  elem_t order_modulus;
  derived_t derived;
  logic setup_busy;
  logic seed_valid;
  word_t seed;

  ipk_mul_setup #(
      .cfg_t(cfg_t)
  ) u_setup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_valid_i    (cfg_valid_i),
      .cfg_i          (cfg_i),
      .busy_o         (setup_busy),
      .mode_o         (mode),
      .field_modulus_o(field_modulus),
      .order_modulus_o(order_modulus),
      .derived_o      (derived),
      .seed_valid_o   (seed_valid),
      .seed_o         (seed)
  );

  assign cfg_busy_o = setup_busy;

  // Product parameters from the first beat
  product_t incoming;
  word_count_t incoming_words;

  always_comb begin
    incoming_words = (req_i.mod_sel == ModOrder) ? mode.words_n : mode.words_p;
    incoming = '0;
    incoming.mod_sel = req_i.mod_sel;
    incoming.words = incoming_words;
    incoming.chunks = chunk_index_t'((incoming_words + word_count_t'(ChunkWords - 1)) >> 2);
    incoming.dst = req_i.dst;
    incoming.carryless = !req_i.plain && req_i.mod_sel == ModField && mode.field_mode != FieldPrime;
    if (req_i.plain) begin
      incoming.prog = ProgPlain;
    end else if (req_i.mod_sel == ModField && mode.field_mode == FieldBinaryFast) begin
      incoming.prog = ProgFast;
    end else begin
      incoming.prog = ProgMont;
    end
  end

  // Out of reset from the first clock edge after reset ends, so that no beat
  // is taken and no row is reported while the unit is held in reset
  logic running;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running <= 1'b0;
    end else begin
      running <= 1'b1;
    end
  end

  // Operand receive
  logic receiving;
  context_t receive_context;
  context_t target;
  logic accept;
  logic context_free[NumContexts];
  logic load_valid[NumContexts];
  context_t older;

  // An idle context is preferred as target, so that the first row of the
  // product can go out with its first beat without waiting on the grant
  logic context_idle[NumContexts];
  logic any_idle;
  context_t idle_target;
  logic first_beat[NumContexts];

  always_comb begin
    any_idle = context_idle[0] || context_idle[1];
    idle_target = context_idle[0] ? context_t'(0) : context_t'(1);
    for (int unsigned x = 0; x < NumContexts; x++) begin
      first_beat[x] = req_valid_i && running && !setup_busy && !receiving && any_idle &&
          idle_target == context_t'(x);
    end
  end

  always_comb begin
    if (receiving) begin
      target = receive_context;
    end else if (any_idle) begin
      target = idle_target;
    end else begin
      target = context_free[0] ? context_t'(0) : context_t'(1);
    end
    req_ready_o = running && !setup_busy && (receiving || context_free[0] || context_free[1]);
    accept = req_valid_i && req_ready_o;
    for (int unsigned x = 0; x < NumContexts; x++) begin
      load_valid[x] = accept && target == context_t'(x);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      receiving <= 1'b0;
      receive_context <= '0;
      older <= '0;
    end else if (zeroize_i) begin
      receiving <= 1'b0;
      receive_context <= '0;
      older <= '0;
    end else if (accept) begin
      receiving <= !req_i.last;
      receive_context <= target;
      if (!receiving) begin
        older <= context_free[~target] ? target : ~target;
      end
    end
  end

  // First reduction digit, formed from the low words of the first beat so
  // that the first reduction row need not wait for M(0,0) to accumulate. The
  // two multiplies take two cycles each, tree then add, so no cycle holds a
  // whole 64 x 64 multiply.
  typedef struct packed {
    word_t sum;
    word_t carry;
  } word_pair_t;

  function automatic word_pair_t word_add3(word_t a, word_t b, word_t c, logic carryless);
    word_pair_t out;
    out.sum   = a ^ b ^ c;
    out.carry = ((a & b) | (a & c) | (b & c)) << 1;
    if (carryless) begin
      out.carry = '0;
    end
    return out;
  endfunction

  function automatic word_pair_t word_add4(word_t a, word_t b, word_t c, word_t d, logic carryless);
    word_pair_t first;
    first = word_add3(a, b, c, carryless);
    return word_add3(first.sum, first.carry, d, carryless);
  endfunction

  // Partial products and four 4:2 levels of the low word of a times b
  function automatic word_t [3:0] word_tree(word_t a, word_t b, logic carryless);
    word_t partial[WordBits];
    word_t level1[WordBits/2];
    word_t level2[WordBits/4];
    word_t level3[WordBits/8];
    word_t [3:0] level4;
    word_pair_t step;
    for (int unsigned i = 0; i < WordBits; i++) begin
      partial[i] = b[i] ? (a << i) : '0;
    end
    for (int unsigned i = 0; i < WordBits / 4; i++) begin
      step = word_add4(partial[4*i], partial[4*i+1], partial[4*i+2], partial[4*i+3], carryless);
      level1[2*i] = step.sum;
      level1[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 8; i++) begin
      step = word_add4(level1[4*i], level1[4*i+1], level1[4*i+2], level1[4*i+3], carryless);
      level2[2*i] = step.sum;
      level2[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 16; i++) begin
      step = word_add4(level2[4*i], level2[4*i+1], level2[4*i+2], level2[4*i+3], carryless);
      level3[2*i] = step.sum;
      level3[2*i+1] = step.carry;
    end
    for (int unsigned i = 0; i < WordBits / 32; i++) begin
      step = word_add4(level3[4*i], level3[4*i+1], level3[4*i+2], level3[4*i+3], carryless);
      level4[2*i] = step.sum;
      level4[2*i+1] = step.carry;
    end
    return level4;
  endfunction

  localparam int unsigned FirstStages = 3;

  logic first_start;
  word_t incoming_inverse;
  logic first_valid[FirstStages];
  context_t first_context[FirstStages];
  logic first_carryless[FirstStages];
  word_t first_inverse[FirstStages-1];
  word_t [3:0] first_word_tree;
  word_t first_word;
  word_t [3:0] first_quotient_tree;
  word_pair_t word_pair;
  word_pair_t quotient_pair;
  word_t word_total;
  word_t first_quotient;

  always_comb begin
    if (incoming.mod_sel == ModOrder) begin
      incoming_inverse = derived.order_inverse;
    end else if (incoming.carryless) begin
      incoming_inverse = derived.poly_inverse;
    end else begin
      incoming_inverse = derived.field_inverse;
    end
    first_start = accept && !receiving && incoming.prog == ProgMont;
  end

  // Stage valid bits and contexts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < FirstStages; i++) begin
        first_valid[i]   <= 1'b0;
        first_context[i] <= '0;
      end
    end else if (zeroize_i) begin
      for (int unsigned i = 0; i < FirstStages; i++) begin
        first_valid[i]   <= 1'b0;
        first_context[i] <= '0;
      end
    end else begin
      first_valid[0] <= first_start;
      if (first_start) begin
        first_context[0] <= target;
      end
      for (int unsigned i = 1; i < FirstStages; i++) begin
        first_valid[i] <= first_valid[i-1];
        if (first_valid[i-1]) begin
          first_context[i] <= first_context[i-1];
        end
      end
    end
  end

  // Low word of a_0 b_0, then that word times the modulus constant
  assign word_pair = word_add4(
      first_word_tree[0],
      first_word_tree[1],
      first_word_tree[2],
      first_word_tree[3],
      first_carryless[0]
  );

  ipk_mul_adder #(
      .Width(WordBits)
  ) u_first_word (
      .a_i    (word_pair.sum),
      .b_i    (word_pair.carry),
      .carry_i(1'b0),
      .sum_o  (word_total)
  );

  assign quotient_pair = word_add4(
      first_quotient_tree[0],
      first_quotient_tree[1],
      first_quotient_tree[2],
      first_quotient_tree[3],
      first_carryless[2]
  );

  ipk_mul_adder #(
      .Width(WordBits)
  ) u_first_quotient (
      .a_i    (quotient_pair.sum),
      .b_i    (quotient_pair.carry),
      .carry_i(1'b0),
      .sum_o  (first_quotient)
  );

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      first_word_tree <= '0;
      first_word <= '0;
      first_quotient_tree <= '0;
      for (int unsigned i = 0; i < FirstStages; i++) begin
        first_carryless[i] <= 1'b0;
      end
      for (int unsigned i = 0; i < FirstStages - 1; i++) begin
        first_inverse[i] <= '0;
      end
    end else begin
      if (first_start) begin
        first_word_tree <= word_tree(
            req_i.a[WordBits-1:0], req_i.b[WordBits-1:0], incoming.carryless
        );
        first_inverse[0] <= incoming_inverse;
        first_carryless[0] <= incoming.carryless;
      end
      if (first_valid[0]) begin
        first_word <= word_total;
        first_inverse[1] <= first_inverse[0];
        first_carryless[1] <= first_carryless[0];
      end
      if (first_valid[1]) begin
        first_quotient_tree <= word_tree(first_word, first_inverse[1], first_carryless[1]);
        first_carryless[2]  <= first_carryless[1];
      end
    end
  end

  // Contexts, accumulators and the row pipeline
  logic cand_valid[NumContexts];
  logic cand_chain[NumContexts];
  logic cand_lead[NumContexts];
  word_t cand_digit[NumContexts];
  chunk_t cand_chunk[NumContexts];
  word_t cand_lookahead_a[NumContexts];
  word_t cand_lookahead_b[NumContexts];
  row_tag_t cand_tag[NumContexts];
  logic grant[NumContexts];
  logic emit_done[NumContexts];
  acc_t acc_sum[NumContexts];
  acc_t acc_carry[NumContexts];
  logic acc_carry_in[NumContexts];
  word_t acc_quotient[NumContexts];
  high_t acc_high[NumContexts];
  logic acc_valid;

  logic inflight_valid[InflightRows];
  row_tag_t inflight_tag[InflightRows];
  logic row_valid;
  row_tag_t row_tag;
  row_t row_sum;
  row_t row_carry;
  word_t row_lookahead;
  word_t row_inverse;

  always_comb begin
    if (row_tag.info.mod_sel == ModOrder) begin
      row_inverse = derived.order_inverse;
    end else if (row_tag.info.carryless) begin
      row_inverse = derived.poly_inverse;
    end else begin
      row_inverse = derived.field_inverse;
    end
  end

  for (genvar x = 0; x < NumContexts; x++) begin : g_context
    ipk_mul_ctx #(
        .req_t(req_t),
        .Index(x)
    ) u_ctx (
        .clk_i             (clk_i),
        .rst_ni            (rst_ni),
        .zeroize_i         (zeroize_i),
        .load_valid_i      (load_valid[x]),
        .load_first_i      (!receiving),
        .first_beat_i      (first_beat[x]),
        .load_req_i        (req_i),
        .load_product_i    (incoming),
        .derived_i         (derived),
        .m_i               (mode.m),
        .field_modulus_i   (field_modulus),
        .order_modulus_i   (order_modulus),
        .first_valid_i     (first_valid[2] && first_context[2] == context_t'(x)),
        .first_quotient_i  (first_quotient),
        .quotient_i        (acc_quotient[x]),
        .high_i            (acc_high[x]),
        .inflight_valid_i  (inflight_valid),
        .inflight_tag_i    (inflight_tag),
        .grant_i           (grant[x]),
        .emit_done_i       (emit_done[x]),
        .free_o            (context_free[x]),
        .idle_o            (context_idle[x]),
        .cand_valid_o      (cand_valid[x]),
        .cand_chain_o      (cand_chain[x]),
        .cand_lead_o       (cand_lead[x]),
        .cand_digit_o      (cand_digit[x]),
        .cand_chunk_o      (cand_chunk[x]),
        .cand_lookahead_a_o(cand_lookahead_a[x]),
        .cand_lookahead_b_o(cand_lookahead_b[x]),
        .cand_tag_o        (cand_tag[x])
    );

  end

  assign acc_valid = row_valid && !row_tag.dummy;

  ipk_mul_acc u_acc (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .zeroize_i      (zeroize_i),
      .row_valid_i    (acc_valid),
      .row_tag_i      (row_tag),
      .row_sum_i      (row_sum),
      .row_carry_i    (row_carry),
      .row_lookahead_i(row_lookahead),
      .inverse_i      (row_inverse),
      .m_i            (mode.m),
      .sum_o          (acc_sum),
      .carry_o        (acc_carry),
      .carry_in_o     (acc_carry_in),
      .quotient_o     (acc_quotient),
      .high_o         (acc_high)
  );

  // Issue. Every row of a lead product goes first, then chain rows
  // (reduction and fold digits), then the context holding the older product.
  context_t pick;
  logic real_row;
  logic issue_valid;
  row_tag_t issue_tag;
  word_t issue_digit;
  chunk_t issue_chunk;
  word_t issue_lookahead_a;
  word_t issue_lookahead_b;
  word_t dummy_digit;
  chunk_t dummy_chunk;

  always_comb begin
    if (cand_valid[0] && cand_valid[1]) begin
      if (cand_lead[0] != cand_lead[1]) begin
        pick = cand_lead[1] ? context_t'(1) : context_t'(0);
      end else if (cand_chain[0] != cand_chain[1]) begin
        pick = cand_chain[1] ? context_t'(1) : context_t'(0);
      end else begin
        pick = older;
      end
    end else begin
      pick = cand_valid[1] ? context_t'(1) : context_t'(0);
    end
    real_row = cand_valid[0] || cand_valid[1];
    for (int unsigned x = 0; x < NumContexts; x++) begin
      grant[x] = real_row && pick == context_t'(x);
    end
    issue_valid = real_row || (secret_i && running);
    if (real_row) begin
      issue_tag = cand_tag[pick];
      issue_digit = cand_digit[pick];
      issue_chunk = cand_chunk[pick];
      issue_lookahead_a = cand_lookahead_a[pick];
      issue_lookahead_b = cand_lookahead_b[pick];
    end else begin
      issue_lookahead_a = '0;
      issue_lookahead_b = '0;
      issue_tag = '0;
      issue_tag.dummy = 1'b1;
      issue_digit = dummy_digit;
      issue_chunk = dummy_chunk;
    end
  end

  assign row_issue_o = issue_valid;
  assign row_dummy_o = issue_valid && !real_row;

  ipk_mul_lfsr u_lfsr (
      .clk_i       (clk_i),
      .zeroize_i   (zeroize_i),
      .seed_valid_i(seed_valid),
      .seed_i      (seed),
      .digit_o     (dummy_digit),
      .chunk_o     (dummy_chunk)
  );

  ipk_mul_row u_row (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .zeroize_i          (zeroize_i),
      .issue_valid_i      (issue_valid),
      .issue_tag_i        (issue_tag),
      .issue_digit_i      (issue_digit),
      .issue_chunk_i      (issue_chunk),
      .issue_lookahead_a_i(issue_lookahead_a),
      .issue_lookahead_b_i(issue_lookahead_b),
      .inflight_valid_o   (inflight_valid),
      .inflight_tag_o     (inflight_tag),
      .result_valid_o     (row_valid),
      .result_tag_o       (row_tag),
      .result_sum_o       (row_sum),
      .result_carry_o     (row_carry),
      .result_lookahead_o (row_lookahead)
  );

  // Drain of finished products
  logic drain_valid;
  row_tag_t drain_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_valid <= 1'b0;
    end else if (zeroize_i) begin
      drain_valid <= 1'b0;
    end else begin
      drain_valid <= row_valid && !row_tag.dummy && row_tag.last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      drain_tag <= '0;
    end else if (row_valid && !row_tag.dummy && row_tag.last) begin
      drain_tag <= row_tag;
    end
  end

  ipk_mul_out #(
      .rsp_t(rsp_t)
  ) u_out (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .zeroize_i       (zeroize_i),
      .drain_valid_i   (drain_valid),
      .drain_tag_i     (drain_tag),
      .drain_sum_i     (result_t'(acc_sum[drain_tag.context_id])),
      .drain_carry_i   (result_t'(acc_carry[drain_tag.context_id])),
      .drain_carry_in_i(acc_carry_in[drain_tag.context_id]),
      .m_i             (mode.m),
      .field_modulus_i (field_modulus),
      .order_modulus_i (order_modulus),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .emit_done_o     (emit_done)
  );

`ifndef SYNTHESIS
  logic [2:0] outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding <= '0;
    end else if (zeroize_i) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 3'(accept && !receiving) - 3'(rsp_valid_o && rsp_o.last);
    end
  end

  // Operand beats hold while stalled
  assert property (@(posedge clk_i) disable iff (!rst_ni || zeroize_i)
      req_valid_i && !req_ready_o |=> req_valid_i && $stable(
      req_i
  ))
  else $error("request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> outstanding != '0)
  else $error("result without a product in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) secret_i && running |-> row_issue_o)
  else $error("idle row cycle in secret mode");

  assert property (@(posedge clk_i) disable iff (!rst_ni) row_valid && row_tag.dummy |->
      !acc_valid && !(drain_valid && drain_tag.dummy))
  else $error("dummy row written into an accumulator");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !setup_busy)
  else $error("product accepted during set-up");

  // The curve changes only while no product is in the unit
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_valid_i && cfg_i.sel != CfgSeed |-> outstanding == '0 && !receiving)
  else $error("set-up write with a product in flight");

  // Beats of one product come in chunk order and end on the last chunk
  chunk_index_t expected_beat;
  chunk_index_t expected_chunks;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_beat   <= '0;
      expected_chunks <= '0;
    end else if (zeroize_i) begin
      expected_beat <= '0;
    end else if (accept) begin
      expected_beat <= req_i.last ? '0 : (receiving ? expected_beat : '0) + 1'b1;
      if (!receiving) begin
        expected_chunks <= incoming.chunks;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept |-> req_i.chunk == (receiving ? expected_beat : '0) &&
      req_i.last == ((receiving ? expected_beat : '0) ==
                     (receiving ? expected_chunks : incoming.chunks) - 1'b1))
  else $error("operand beat out of order");
`endif

endmodule
