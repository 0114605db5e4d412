// Multiplier output stage.
// The cycle after a product's last row has accumulated, its accumulator is
// resolved and, in parallel, the modulus is subtracted from it through one
// carry-save step and one wide add. The difference is kept when it does not
// borrow (integer Montgomery only), the words above the element are masked,
// and the result is parked in its context's slot. The emitter sends one
// 256-bit chunk a cycle, in the order the results arrived, and an idle
// emitter starts in the cycle the result is formed.
// Both sums are formed for every product, so the timing never shows whether the
// subtraction was taken.
module ipk_mul_out
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
#(
    parameter type rsp_t = mul_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     zeroize_i,
    input  logic     drain_valid_i,
    // The row fields of the tag ride along unread
    /* verilator lint_off UNUSEDSIGNAL */
    input  row_tag_t drain_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  result_t  drain_sum_i,
    input  result_t  drain_carry_i,
    input  logic     drain_carry_in_i,
    input  degree_t  m_i,
    input  elem_t    field_modulus_i,
    input  elem_t    order_modulus_i,
    output logic     rsp_valid_o,
    output rsp_t     rsp_o,
    output logic     emit_done_o     [NumContexts]
);

  // Two guard bits: the value is below 2^641 and the sign sits on top
  localparam int unsigned WideBits = ResultBits + 2;
  localparam int unsigned GroupBits = 4;
  localparam int unsigned Groups = (WideBits + GroupBits - 1) / GroupBits;
  localparam int unsigned PaddedBits = Groups * GroupBits;
  localparam int unsigned GroupLevels = $clog2(Groups);

  typedef logic [WideBits-1:0] wide_t;
  typedef logic [PaddedBits-1:0] padded_t;
  typedef logic [Groups-1:0] groups_t;

  // Sparse prefix add. A Kogge-Stone tree forms the carry into every group of
  // four bits, and the carries inside a group follow from its own prefixes.
  function automatic wide_t add_wide(wide_t a, wide_t b, logic carry_in);
    padded_t bit_generate;
    padded_t bit_propagate;
    padded_t local_generate;
    padded_t local_propagate;
    groups_t group_generate;
    groups_t group_propagate;
    groups_t group_carry;
    padded_t carry;

    bit_generate  = padded_t'(a) & padded_t'(b);
    bit_propagate = padded_t'(a) ^ padded_t'(b);

    // Prefixes inside each group
    for (int unsigned g = 0; g < Groups; g++) begin
      local_generate[g*GroupBits]  = bit_generate[g*GroupBits];
      local_propagate[g*GroupBits] = bit_propagate[g*GroupBits];
      for (int unsigned j = 1; j < GroupBits; j++) begin
        local_generate[g*GroupBits+j] = bit_generate[g*GroupBits+j] |
            (bit_propagate[g*GroupBits+j] & local_generate[g*GroupBits+j-1]);
        local_propagate[g*GroupBits+j] = bit_propagate[g*GroupBits+j] &
            local_propagate[g*GroupBits+j-1];
      end
      group_generate[g]  = local_generate[g*GroupBits+GroupBits-1];
      group_propagate[g] = local_propagate[g*GroupBits+GroupBits-1];
    end

    // Carry out of every group, with the carry in joined at group 0
    group_generate[0]  = group_generate[0] | (group_propagate[0] & carry_in);
    group_propagate[0] = 1'b0;
    for (int unsigned level = 0; level < GroupLevels; level++) begin
      group_generate  = group_generate | (group_propagate & (group_generate << (1 << level)));
      group_propagate = group_propagate & (group_propagate << (1 << level));
    end
    group_carry = {group_generate[Groups-2:0], carry_in};

    // Carries inside each group
    for (int unsigned g = 0; g < Groups; g++) begin
      carry[g*GroupBits] = group_carry[g];
      for (int unsigned j = 1; j < GroupBits; j++) begin
        carry[g*GroupBits+j] = local_generate[g*GroupBits+j-1] |
            (local_propagate[g*GroupBits+j-1] & group_carry[g]);
      end
    end
    return wide_t'(bit_propagate ^ carry);
  endfunction

  // Resolve and canonical step
  product_t product;
  wide_t sum_wide;
  wide_t carry_wide;
  wide_t inverted;
  wide_t step_sum;
  wide_t step_carry;
  wide_t resolved;
  wide_t difference;
  result_t degree_mask;
  result_t word_mask;
  result_t chosen;
  operand_t final_data;
  word_t final_carry;

  assign product = drain_tag_i.info;
  assign resolved = add_wide(sum_wide, carry_wide, drain_carry_in_i);
  assign difference = add_wide(step_sum, step_carry, 1'b1);

  always_comb begin
    sum_wide = wide_t'(drain_sum_i);
    carry_wide = wide_t'(drain_carry_i);
    inverted = ~((product.mod_sel == ModOrder) ? wide_t'(order_modulus_i) : wide_t'(field_modulus_i));

    // S + C + carry - M as S + C + ~M + carry + 1
    step_sum = sum_wide ^ carry_wide ^ inverted;
    step_carry = (sum_wide & carry_wide) | (sum_wide & inverted) | (carry_wide & inverted);
    step_carry = {step_carry[WideBits-2:0], drain_carry_in_i};

    for (int unsigned b = 0; b < ResultBits; b++) begin
      degree_mask[b] = (b < 32'(m_i));
    end
    for (int unsigned w = 0; w < ResultWords; w++) begin
      word_mask[w*WordBits+:WordBits] = (w < 32'(product.words)) ? '1 : '0;
    end

    chosen = resolved[ResultBits-1:0];
    if (product.prog == ProgMont && !product.carryless && !difference[WideBits-1]) begin
      chosen = difference[ResultBits-1:0];
    end
    if (product.prog == ProgFast) begin
      chosen = chosen & degree_mask;
    end
    final_data  = operand_t'(chosen) & operand_t'(word_mask);
    final_carry = '0;
    if (product.prog == ProgPlain) begin
      final_carry = resolved[product.words*WordBits+:WordBits];
    end
  end

  logic resolve_valid;
  context_t resolve_context;

  assign resolve_valid   = drain_valid_i;
  assign resolve_context = drain_tag_i.context_id;

  // Result slots, one per context
  logic slot_valid[NumContexts];
  product_t slot_product[NumContexts];
  operand_t slot_data[NumContexts];
  word_t slot_carry[NumContexts];

  // Emitter. An idle emitter sends the first beat of a result in the cycle
  // the result is formed, straight from the canonical step.
  logic active;
  context_t active_slot;
  chunk_index_t beat;
  logic emitting;
  logic direct;
  context_t current;
  chunk_index_t current_beat;
  chunk_index_t current_chunks;
  rf_addr_t current_dst;
  chunk_t current_data;
  word_t current_carry;
  logic final_beat;

  always_comb begin
    direct   = !active && !slot_valid[0] && !slot_valid[1] && resolve_valid;
    emitting = active || slot_valid[0] || slot_valid[1] || direct;
    // Results arrive at least a cycle apart and the emitter starts at once,
    // so two waiting slots only occur while one of them is being sent
    if (active) begin
      current = active_slot;
    end else if (direct) begin
      current = resolve_context;
    end else begin
      current = slot_valid[1] ? context_t'(1) : context_t'(0);
    end
    current_beat = active ? beat : '0;
    current_chunks = direct ? product.chunks : slot_product[current].chunks;
    current_dst = direct ? product.dst : slot_product[current].dst;
    current_data = direct ? final_data[ChunkBits-1:0] :
        slot_data[current][current_beat*ChunkBits+:ChunkBits];
    current_carry = direct ? final_carry : slot_carry[current];
    final_beat = emitting && current_beat == current_chunks - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned x = 0; x < NumContexts; x++) begin
        slot_valid[x] <= 1'b0;
      end
      active <= 1'b0;
      active_slot <= '0;
      beat <= '0;
    end else if (zeroize_i) begin
      for (int unsigned x = 0; x < NumContexts; x++) begin
        slot_valid[x] <= 1'b0;
      end
      active <= 1'b0;
      active_slot <= '0;
      beat <= '0;
    end else begin
      if (emitting) begin
        if (final_beat) begin
          active <= 1'b0;
          beat <= '0;
          slot_valid[current] <= 1'b0;
        end else begin
          active <= 1'b1;
          active_slot <= current;
          beat <= current_beat + 1'b1;
        end
      end
      // A one-beat result sent directly never occupies its slot
      if (resolve_valid && !(direct && final_beat)) begin
        slot_valid[resolve_context] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      for (int unsigned x = 0; x < NumContexts; x++) begin
        slot_product[x] <= '0;
        slot_data[x] <= '0;
        slot_carry[x] <= '0;
      end
    end else if (resolve_valid) begin
      slot_product[resolve_context] <= product;
      slot_data[resolve_context] <= final_data;
      slot_carry[resolve_context] <= final_carry;
    end
  end

  always_comb begin
    for (int unsigned x = 0; x < NumContexts; x++) begin
      emit_done_o[x] = final_beat && current == context_t'(x);
    end
    rsp_valid_o = emitting;
    rsp_o = '0;
    rsp_o.dst = current_dst;
    rsp_o.chunk = current_beat;
    rsp_o.last = final_beat;
    rsp_o.data = current_data;
    rsp_o.carry_word = final_beat ? current_carry : '0;
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_valid[0] && slot_valid[1] |-> active)
  else $error("two results waiting while the emitter is idle");

  // A context has at most one result waiting
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_valid |-> !slot_valid[resolve_context] || (final_beat && current == resolve_context))
  else $error("result slot overrun");

  // Integer Montgomery results are below twice the modulus before the step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_valid && product.prog == ProgMont && !product.carryless |->
      resolved < (~inverted << 1))
  else $error("Montgomery result out of range before the final subtraction");
`endif

endmodule
