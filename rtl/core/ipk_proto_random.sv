// Random operand fill of one core.
// We take random words from the rng port and write them one by one into a register file
// entry. In sampling mode the bits at and above the modulus bit length are cleared, each word
// is compared with the matching modulus word from the staging bank as it passes, and a
// candidate outside [1, modulus - 1] is dropped and drawn again. Without the compare only a
// zero candidate is drawn again, which serves a binary field, whose bound 2^m the top
// clearing already gives. The number of draws depends
// only on the random words, and every draw takes the same steps.
module ipk_proto_random
  import ipk_pkg::*;
#(
    parameter type rf_wr_t   = ipk_pkg::rf_wr_t,
    parameter type rng_rsp_t = ipk_pkg::rng_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    input  logic        start_i,
    input  word_count_t words_i,
    input  logic        sample_i,
    input  logic        below_i,
    input  degree_t     bits_i,
    input  stage_addr_t modulus_i,
    input  rf_addr_t    dst_i,
    output logic        busy_o,
    output logic        done_o,
    output logic        parity_error_o,

    // Random words
    input  logic     rng_valid_i,
    output logic     rng_ready_o,
    input  rng_rsp_t rng_i,

    // Staging reads of the modulus, data one cycle after the request
    output logic        ram_valid_o,
    output stage_addr_t ram_addr_o,
    input  word_t       ram_rdata_i,

    // Register file writes
    output logic   rf_wr_valid_o,
    output rf_wr_t rf_wr_o
);

  // Control state, covered by one parity bit
  typedef struct packed {
    logic        busy;
    logic        sampling;
    logic        below;
    word_count_t words;
    degree_t     bits;
    stage_addr_t modulus;
    rf_addr_t    dst;
    word_count_t index;
    logic        reading;
    logic        held;
    logic        less;
    logic        nonzero;
  } state_t;

  state_t state_q, state_d;
  logic parity_q;
  logic done_q;
  word_t modulus_q;

  // Word in flight
  logic take;
  logic last_word;
  logic [DegreeBits:0] bits_left;
  word_t keep_mask;
  word_t word;
  logic accept;

  assign take = rng_valid_i && rng_ready_o;
  assign last_word = (state_q.index == state_q.words - 1'b1);
  assign bits_left = {1'b0, state_q.bits} - (DegreeBits + 1)'({state_q.index, 6'b0});

  always_comb begin
    if (!state_q.sampling || (!bits_left[DegreeBits] && bits_left >= (DegreeBits + 1)'(64))) begin
      keep_mask = '1;
    end else if (bits_left[DegreeBits] || bits_left == '0) begin
      keep_mask = '0;
    end else begin
      keep_mask = (word_t'(1) << bits_left[5:0]) - word_t'(1);
    end
  end

  assign word = rng_i.data & keep_mask;

  // Serial compare from the least significant word up
  logic less_next;
  logic nonzero_next;

  assign less_next = !state_q.below || (word < modulus_q) || ((word == modulus_q) && state_q.less);
  assign nonzero_next = state_q.nonzero || (word != '0);
  assign accept = !state_q.sampling || (less_next && nonzero_next);

  assign rng_ready_o = state_q.busy && (state_q.held || !state_q.sampling || !state_q.below);
  assign ram_valid_o = state_q.busy && state_q.sampling && state_q.below && !state_q.held &&
      !state_q.reading;
  assign ram_addr_o = state_q.modulus + stage_addr_t'(state_q.index);

  always_comb begin
    state_d = state_q;
    if (abort_i) begin
      state_d = '0;
    end else if (start_i) begin
      state_d = '0;
      state_d.busy = 1'b1;
      state_d.sampling = sample_i;
      state_d.below = below_i;
      state_d.words = words_i;
      state_d.bits = bits_i;
      state_d.modulus = modulus_i;
      state_d.dst = dst_i;
    end else if (state_q.busy) begin
      state_d.reading = ram_valid_o;
      if (state_q.reading) begin
        state_d.held = 1'b1;
      end
      if (take) begin
        state_d.held = 1'b0;
        state_d.less = less_next;
        state_d.nonzero = nonzero_next;
        state_d.index = state_q.index + 1'b1;
        if (last_word) begin
          state_d.index = '0;
          state_d.less = 1'b0;
          state_d.nonzero = 1'b0;
          state_d.busy = !accept;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      parity_q <= 1'b0;
      done_q <= 1'b0;
      modulus_q <= '0;
    end else begin
      state_q  <= state_d;
      parity_q <= ^state_d;
      done_q   <= take && last_word && accept && !abort_i;
      if (state_q.reading) begin
        modulus_q <= ram_rdata_i;
      end else if (abort_i) begin
        modulus_q <= '0;
      end
    end
  end

  assign parity_error_o = (^state_q != parity_q);

  assign rf_wr_valid_o = take;
  assign rf_wr_o.addr = state_q.dst;
  assign rf_wr_o.chunk = chunk_index_t'(state_q.index >> 2);
  assign rf_wr_o.word_enable = ChunkWords'(1) << state_q.index[1:0];
  assign rf_wr_o.data = {ChunkWords{word}};

  assign busy_o = state_q.busy;
  assign done_o = done_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !state_q.busy)
  else $error("random fill started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> words_i != '0 &&
                   32'(words_i) <= MaxWords)
  else $error("random fill word count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rng_ready_o |-> state_q.busy)
  else $error("random word taken while idle");
`endif

endmodule
