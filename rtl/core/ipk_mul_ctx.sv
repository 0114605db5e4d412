// One product context of the row sequencer: operand latches and the row
// program of the product it holds. The program is fixed by the product kind
// and the curve, and each row waits only on the beats it reads and on rows
// still in the row pipeline, so the issue pattern never depends on data.
// A Montgomery product runs M(0,*), then per digit i the rows R(i,*) and
// M(i+1,*). The reduction row R(i,0) also carries a_(i+1) and b_0, whose low
// product the accumulator adds when it forms q_(i+1), so M(i+1,0) may land
// anywhere before R(i+1,0). The binary fast product runs every M row top word
// first and then the fold rows D(j,*) from the top digit down.
module ipk_mul_ctx
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
#(
    parameter type req_t = mul_req_t,
    parameter int unsigned Index = 0
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     zeroize_i,
    input  logic     load_valid_i,
    input  logic     load_first_i,
    // The first beat of a product is on the request port for this context
    input  logic     first_beat_i,
    // Only some fields of these are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  req_t     load_req_i,
    input  product_t load_product_i,
    input  derived_t derived_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  degree_t  m_i,
    input  elem_t    field_modulus_i,
    input  elem_t    order_modulus_i,
    input  logic     first_valid_i,
    input  word_t    first_quotient_i,
    input  word_t    quotient_i,
    input  high_t    high_i,
    input  logic     inflight_valid_i  [InflightRows],
    input  row_tag_t inflight_tag_i    [InflightRows],
    input  logic     grant_i,
    input  logic     emit_done_i,
    output logic     free_o,
    output logic     idle_o,
    output logic     cand_valid_o,
    output logic     cand_chain_o,
    output logic     cand_lead_o,
    output word_t    cand_digit_o,
    output chunk_t   cand_chunk_o,
    output word_t    cand_lookahead_a_o,
    output word_t    cand_lookahead_b_o,
    output row_tag_t cand_tag_o
);

  typedef enum logic [2:0] {
    StIdle,
    StFirst,
    StReduce,
    StReduceRest,
    StRest,
    StFastM,
    StFold
  } state_e;

  state_e state;
  product_t product;
  operand_t operand_a;
  operand_t operand_b;
  logic [ChunkIndexBits:0] beats;
  digit_index_t digit;
  chunk_index_t chunk;
  word_t held_digit;
  word_t first_quotient;
  logic first_ready;
  logic draining;
  logic lead;

  // Program position helpers
  digit_index_t last_digit;
  chunk_index_t last_chunk;
  chunk_index_t last_fold_chunk;
  digit_index_t next_digit;

  assign last_digit = digit_index_t'(product.words) - 1'b1;
  assign last_chunk = product.chunks - 1'b1;
  assign last_fold_chunk = derived_i.fold_chunks - 1'b1;
  assign next_digit = digit + 1'b1;

  // Dependencies in the row pipeline. A fold digit waits for the
  // multiplicand rows that reach its window and for the folds that the
  // set-up table names.
  localparam int unsigned BitPosBits = $clog2(2 * AccBits);

  typedef logic [BitPosBits-1:0] bit_pos_t;

  logic quotient_pending;
  logic multiplicand_pending;
  logic fold_pending;
  digit_index_t distance[InflightRows];
  bit_pos_t window_low;
  bit_pos_t window_high;
  bit_pos_t row_low[InflightRows];
  bit_pos_t row_high[InflightRows];

  always_comb begin
    quotient_pending = 1'b0;
    multiplicand_pending = 1'b0;
    fold_pending = 1'b0;
    window_low = bit_pos_t'(m_i) + (bit_pos_t'(digit) << 6);
    window_high = window_low + bit_pos_t'(WordBits - 1);
    for (int unsigned s = 0; s < InflightRows; s++) begin
      distance[s] = inflight_tag_i[s].digit_index - digit;
      row_low[s]  = bit_pos_t'(inflight_tag_i[s].offset) << 6;
      row_high[s] = row_low[s] + bit_pos_t'(RowBits - 1);
      if (inflight_valid_i[s] && !inflight_tag_i[s].dummy &&
          inflight_tag_i[s].context_id == context_t'(Index)) begin
        quotient_pending |= inflight_tag_i[s].form_q;
        multiplicand_pending |= inflight_tag_i[s].multiplicand &&
            row_high[s] >= window_low && row_low[s] <= window_high;
        fold_pending |= inflight_tag_i[s].fold && inflight_tag_i[s].digit_index > digit &&
            derived_i.fold_wait[distance[s]];
      end
    end
  end

  // Row in program order
  word_t  a_word;
  word_t  a_next_word;
  chunk_t b_chunk;
  chunk_t modulus_chunk;
  elem_t  modulus;

  always_comb begin
    modulus = (product.mod_sel == ModOrder) ? order_modulus_i : field_modulus_i;
    a_word = operand_a[digit*WordBits+:WordBits];
    a_next_word = operand_a[next_digit*WordBits+:WordBits];
    b_chunk = operand_b[chunk*ChunkBits+:ChunkBits];
    modulus_chunk = chunk_t'(elem_t'(modulus >> (chunk * ChunkBits)));
  end

  // Words of the last chunk above the element are dropped on load
  chunk_t load_mask;
  word_count_t load_words;
  logic [ChunkIndexBits:0] load_beat;

  always_comb begin
    load_words = load_first_i ? load_product_i.words : product.words;
    load_beat  = load_first_i ? '0 : beats;
    for (int unsigned w = 0; w < ChunkWords; w++) begin
      load_mask[w*WordBits+:WordBits] =
          (32'(load_beat) * ChunkWords + w < 32'(load_words)) ? '1 : '0;
    end
  end

  logic ready;
  logic bypass_granted;
  logic chain;
  logic row_last;
  word_t row_digit;
  chunk_t row_chunk;
  row_tag_t tag;
  logic [ChunkIndexBits:0] beat_needed;
  word_t lookahead_a;
  word_t lookahead_b;

  always_comb begin
    ready = 1'b1;
    chain = 1'b0;
    row_last = 1'b0;
    row_digit = a_word;
    row_chunk = b_chunk;
    beat_needed = '0;
    lookahead_a = '0;
    lookahead_b = '0;
    tag = '0;
    tag.context_id = context_t'(Index);
    tag.info = product;

    unique case (state)
      StFirst: begin
        tag.first = (chunk == '0);
        tag.multiplicand = 1'b1;
        tag.offset = offset_t'(chunk) << 2;
        beat_needed = (ChunkIndexBits + 1)'(chunk);
        row_last = product.prog == ProgPlain && chunk == last_chunk;
      end
      StReduce: begin
        tag.shift = 1'b1;
        tag.form_q = (digit != last_digit);
        row_digit = (digit == '0) ? first_quotient : quotient_i;
        row_chunk = modulus_chunk;
        chain = 1'b1;
        ready = (digit == '0) ? first_ready : !quotient_pending;
        row_last = (digit == last_digit) && (chunk == last_chunk);
        if (digit != last_digit) begin
          lookahead_a = a_next_word;
          lookahead_b = operand_b[WordBits-1:0];
          beat_needed = (ChunkIndexBits + 1)'(next_digit >> 2);
        end
      end
      StReduceRest: begin
        tag.offset = (offset_t'(chunk) << 2) - 1'b1;
        row_digit  = held_digit;
        row_chunk  = modulus_chunk;
        row_last   = (digit == last_digit) && (chunk == last_chunk);
      end
      StRest: begin
        tag.multiplicand = 1'b1;
        tag.offset = offset_t'(chunk) << 2;
        row_digit = a_next_word;
        beat_needed = (ChunkIndexBits + 1)'(chunk);
        if ((next_digit >> 2) > digit_index_t'(chunk)) begin
          beat_needed = (ChunkIndexBits + 1)'(next_digit >> 2);
        end
      end
      StFastM: begin
        tag.first = (digit == last_digit) && (chunk == '0);
        tag.multiplicand = 1'b1;
        tag.offset = offset_t'(digit) + (offset_t'(chunk) << 2);
        beat_needed = (ChunkIndexBits + 1)'(last_chunk);
      end
      StFold: begin
        tag.fold = 1'b1;
        tag.digit_index = digit;
        tag.offset = offset_t'(digit) + (offset_t'(chunk) << 2);
        row_digit = (chunk == '0) ? high_i[digit*WordBits+:WordBits] : held_digit;
        row_chunk = modulus_chunk;
        chain = (chunk == '0);
        ready = (chunk != '0) || (!multiplicand_pending && !fold_pending);
        row_last = (digit == '0) && (chunk == last_fold_chunk);
      end
      default: begin
        // First row straight from the first beat of the next product. A
        // binary fast product starts with its top word, which is in the
        // first beat only when the element is one chunk.
        ready = first_beat_i && (load_product_i.prog != ProgFast || load_product_i.chunks == 1);
        tag.info = load_product_i;
        tag.first = 1'b1;
        tag.multiplicand = 1'b1;
        row_chunk = load_req_i.b & load_mask;
        row_digit = load_req_i.a[WordBits-1:0];
        row_last = load_product_i.prog == ProgPlain && load_product_i.chunks == 1;
        if (load_product_i.prog == ProgFast) begin
          tag.offset = offset_t'(load_product_i.words) - 1'b1;
          row_digit  = load_req_i.a[(32'(load_product_i.words)-1)*WordBits+:WordBits];
        end
      end
    endcase

    tag.last = row_last;
    if (state != StIdle && beats <= beat_needed) begin
      ready = 1'b0;
    end

    // The result slot of the previous product must be empty before the
    // last row of the next one issues
    if (row_last && draining) begin
      ready = 1'b0;
    end
  end

  assign cand_valid_o = ready;
  assign idle_o = state == StIdle;
  assign bypass_granted = grant_i && state == StIdle;
  assign cand_chain_o = chain;
  assign cand_lead_o = (state == StIdle) ? load_req_i.lead : lead;
  assign cand_digit_o = row_digit;
  assign cand_chunk_o = row_chunk;
  assign cand_lookahead_a_o = lookahead_a;
  assign cand_lookahead_b_o = lookahead_b;
  assign cand_tag_o = tag;
  // A context takes the next product in the cycle its last row issues
  assign free_o = state == StIdle || (grant_i && row_last);

  // Program advance
  state_e next_state;
  digit_index_t advance_digit;
  chunk_index_t advance_chunk;

  always_comb begin
    next_state = state;
    advance_digit = digit;
    advance_chunk = chunk;
    unique case (state)
      StFirst: begin
        if (chunk != last_chunk) begin
          advance_chunk = chunk + 1'b1;
        end else if (product.prog == ProgPlain) begin
          next_state = StIdle;
        end else begin
          next_state = StReduce;
          advance_digit = '0;
          advance_chunk = '0;
        end
      end
      StReduce, StReduceRest: begin
        if (chunk != last_chunk) begin
          next_state = StReduceRest;
          advance_chunk = chunk + 1'b1;
        end else if (digit == last_digit) begin
          next_state = StIdle;
        end else begin
          next_state = StRest;
          advance_chunk = '0;
        end
      end
      StRest: begin
        if (chunk != last_chunk) begin
          advance_chunk = chunk + 1'b1;
        end else begin
          advance_digit = next_digit;
          advance_chunk = '0;
          next_state = StReduce;
        end
      end
      StFastM: begin
        if (chunk != last_chunk) begin
          advance_chunk = chunk + 1'b1;
        end else if (digit != '0) begin
          advance_digit = digit - 1'b1;
          advance_chunk = '0;
        end else begin
          next_state = StFold;
          advance_digit = derived_i.digits - 1'b1;
          advance_chunk = '0;
        end
      end
      StFold: begin
        if (chunk != last_fold_chunk) begin
          advance_chunk = chunk + 1'b1;
        end else if (digit != '0) begin
          advance_digit = digit - 1'b1;
          advance_chunk = '0;
        end else begin
          next_state = StIdle;
        end
      end
      default: begin
      end
    endcase
  end

  // Sequencer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= StIdle;
      beats <= '0;
      digit <= '0;
      chunk <= '0;
      draining <= 1'b0;
      first_ready <= 1'b0;
      lead <= 1'b0;
    end else if (zeroize_i) begin
      state <= StIdle;
      beats <= '0;
      digit <= '0;
      chunk <= '0;
      draining <= 1'b0;
      first_ready <= 1'b0;
      lead <= 1'b0;
    end else begin
      if (load_valid_i && load_first_i) begin
        first_ready <= 1'b0;
      end else if (first_valid_i) begin
        first_ready <= 1'b1;
      end
      if (load_valid_i && load_first_i) begin
        beats <= (ChunkIndexBits + 1)'(1);
        chunk <= '0;
        lead  <= load_req_i.lead;
        if (load_product_i.prog == ProgFast) begin
          state <= StFastM;
          digit <= digit_index_t'(load_product_i.words) - 1'b1;
        end else begin
          state <= StFirst;
          digit <= '0;
        end

        // The first row went out with the beat. A grant while the context
        // is busy belongs to the last row of the previous product instead.
        if (bypass_granted && load_product_i.prog == ProgFast) begin
          digit <= digit_index_t'(load_product_i.words) - digit_index_t'(2);
        end else if (bypass_granted && load_product_i.chunks != 1) begin
          chunk <= chunk_index_t'(1);
        end else if (bypass_granted && load_product_i.prog == ProgMont) begin
          state <= StReduce;
        end else if (bypass_granted) begin
          state <= StIdle;
        end
      end else begin
        if (load_valid_i) begin
          beats <= beats + 1'b1;
        end
        if (grant_i) begin
          state <= next_state;
          digit <= advance_digit;
          chunk <= advance_chunk;
        end
      end
      if (grant_i && row_last) begin
        draining <= 1'b1;
      end else if (emit_done_i) begin
        draining <= 1'b0;
      end
    end
  end

  // Operand latches and the held reduction digit
  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      product <= '0;
      operand_a <= '0;
      operand_b <= '0;
      held_digit <= '0;
      first_quotient <= '0;
    end else begin
      if (first_valid_i) begin
        first_quotient <= first_quotient_i;
      end
      if (load_valid_i) begin
        if (load_first_i) begin
          product <= load_product_i;
        end
        operand_a[load_beat*ChunkBits+:ChunkBits] <= load_req_i.a & load_mask;
        operand_b[load_beat*ChunkBits+:ChunkBits] <= load_req_i.b & load_mask;
      end
      if (grant_i && chain) begin
        held_digit <= row_digit;
      end
    end
  end

`ifndef SYNTHESIS
  // No row is offered for a product that has not arrived
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i |-> cand_valid_o)
  else $error("grant without a ready row");

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid_i && load_first_i |-> free_o)
  else $error("product loaded into a busy context");

  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_i && row_last |-> !draining)
  else $error("last row issued while the previous result is still pending");
`endif

endmodule
