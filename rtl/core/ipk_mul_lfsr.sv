// Dummy-row operand generator.
// A 64-bit XNOR LFSR (x^64 + x^63 + x^61 + x^60 + 1) advances 64 steps a
// cycle. The newest state is the digit and the four before it form the chunk.
// The XNOR form locks up at all ones rather than at zero, so a zeroized
// generator still runs.
module ipk_mul_lfsr
  import ipk_pkg::*;
(
    input  logic   clk_i,
    input  logic   zeroize_i,
    input  logic   seed_valid_i,
    input  word_t  seed_i,
    output word_t  digit_o,
    output chunk_t chunk_o
);

  localparam int unsigned History = ChunkWords;

  word_t state;
  word_t history  [History];
  word_t advanced;

  always_comb begin
    advanced = state;
    for (int unsigned i = 0; i < WordBits; i++) begin
      advanced = {
        advanced[WordBits-2:0], ~(advanced[63] ^ advanced[62] ^ advanced[60] ^ advanced[59])
      };
    end
  end

  always_ff @(posedge clk_i) begin
    if (zeroize_i) begin
      state <= '0;
      for (int unsigned i = 0; i < History; i++) begin
        history[i] <= '0;
      end
    end else begin
      if (seed_valid_i) begin
        // An all-ones seed would lock, so its top bit is cleared
        state <= {seed_i[WordBits-1] & ~&seed_i, seed_i[WordBits-2:0]};
      end else begin
        state <= advanced;
      end
      history[0] <= state;
      for (int unsigned i = 1; i < History; i++) begin
        history[i] <= history[i-1];
      end
    end
  end

  assign digit_o = state;
  always_comb begin
    for (int unsigned i = 0; i < History; i++) begin
      chunk_o[i*WordBits+:WordBits] = history[i];
    end
  end

endmodule
