// Multiplier output stage.
// The cycle after a product's last row has accumulated, its accumulator is
// resolved with one wide add. The next cycle subtracts the modulus and keeps
// the difference when it does not borrow (integer Montgomery only), masks the
// words above the element, and parks the result in its context's slot. The
// emitter sends one 256-bit chunk a cycle from the slots, older result first.
// Both steps run for every product, so the timing never shows whether the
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
    input  row_tag_t drain_tag_i,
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

  localparam int unsigned CarryPos = ResultBits;

  // Resolve
  result_t resolved;
  result_t degree_mask;

  always_comb begin
    for (int unsigned b = 0; b < ResultBits; b++) begin
      degree_mask[b] = (b < 32'(m_i));
    end
    resolved = drain_sum_i + drain_carry_i + result_t'(drain_carry_in_i);
    if (drain_tag_i.info.prog == ProgFast) begin
      resolved = resolved & degree_mask;
    end
  end

  logic resolve_valid;
  // The row fields of the tag ride along unread
  /* verilator lint_off UNUSEDSIGNAL */
  row_tag_t resolve_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  result_t resolve_value;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resolve_valid <= 1'b0;
    end else if (zeroize_i) begin
      resolve_valid <= 1'b0;
    end else begin
      resolve_valid <= drain_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      resolve_tag   <= '0;
      resolve_value <= '0;
    end else if (drain_valid_i) begin
      resolve_tag   <= drain_tag_i;
      resolve_value <= resolved;
    end
  end

  // Canonical step
  product_t product;
  result_t modulus;
  logic [ResultBits:0] difference;
  result_t chosen;
  result_t word_mask;
  operand_t final_data;
  word_t final_carry;

  assign product = resolve_tag.info;

  always_comb begin
    modulus = (product.mod_sel == ModOrder) ? result_t'(order_modulus_i) : result_t'(field_modulus_i);
    difference = {1'b0, resolve_value} - {1'b0, modulus};
    chosen = resolve_value;
    if (product.prog == ProgMont && !product.carryless && !difference[CarryPos]) begin
      chosen = difference[ResultBits-1:0];
    end
    for (int unsigned w = 0; w < ResultWords; w++) begin
      word_mask[w*WordBits+:WordBits] = (w < 32'(product.words)) ? '1 : '0;
    end
    final_data  = operand_t'(chosen) & operand_t'(word_mask);
    final_carry = '0;
    if (product.prog == ProgPlain) begin
      final_carry = resolve_value[product.words*WordBits+:WordBits];
    end
  end

  // Result slots, one per context
  logic slot_valid[NumContexts];
  product_t slot_product[NumContexts];
  operand_t slot_data[NumContexts];
  word_t slot_carry[NumContexts];
  context_t older;

  // Emitter
  logic active;
  context_t active_slot;
  chunk_index_t beat;
  logic emitting;
  context_t current;
  chunk_index_t current_beat;
  logic final_beat;

  always_comb begin
    emitting = active || slot_valid[0] || slot_valid[1];
    if (active) begin
      current = active_slot;
    end else if (slot_valid[0] && slot_valid[1]) begin
      current = older;
    end else begin
      current = slot_valid[1] ? context_t'(1) : context_t'(0);
    end
    current_beat = active ? beat : '0;
    final_beat   = emitting && current_beat == slot_product[current].chunks - 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned x = 0; x < NumContexts; x++) begin
        slot_valid[x] <= 1'b0;
      end
      older <= '0;
      active <= 1'b0;
      active_slot <= '0;
      beat <= '0;
    end else if (zeroize_i) begin
      for (int unsigned x = 0; x < NumContexts; x++) begin
        slot_valid[x] <= 1'b0;
      end
      older <= '0;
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
      if (resolve_valid) begin
        slot_valid[resolve_tag.context_id] <= 1'b1;
        if (slot_valid[~resolve_tag.context_id] &&
            !(final_beat && current == ~resolve_tag.context_id)) begin
          older <= ~resolve_tag.context_id;
        end else begin
          older <= resolve_tag.context_id;
        end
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
      slot_product[resolve_tag.context_id] <= product;
      slot_data[resolve_tag.context_id] <= final_data;
      slot_carry[resolve_tag.context_id] <= final_carry;
    end
  end

  always_comb begin
    for (int unsigned x = 0; x < NumContexts; x++) begin
      emit_done_o[x] = final_beat && current == context_t'(x);
    end
    rsp_valid_o = emitting;
    rsp_o = '0;
    rsp_o.dst = slot_product[current].dst;
    rsp_o.chunk = current_beat;
    rsp_o.last = final_beat;
    rsp_o.data = slot_data[current][current_beat*ChunkBits+:ChunkBits];
    rsp_o.carry_word = final_beat ? slot_carry[current] : '0;
  end

`ifndef SYNTHESIS
  // A context has at most one result waiting
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_valid |-> !slot_valid[resolve_tag.context_id] ||
      (final_beat && current == resolve_tag.context_id))
  else $error("result slot overrun");

  // Integer Montgomery results are below twice the modulus before the step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      resolve_valid && product.prog == ProgMont && !product.carryless |->
      resolve_value < (modulus << 1))
  else $error("Montgomery result out of range before the final subtraction");
`endif

endmodule
