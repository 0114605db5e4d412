// Scalar register of one core.
// A secret scalar is held as two Boolean shares (share0 random, share1 = k xor share0), and we
// answer the sequencer's bit requests share by share, so no flop ever holds a scalar bit or a
// ladder select bit in the clear. In a verification the same two banks hold the public u1 and
// u2. The exponents p - 2 and n - 2 for Fermat inversion are formed from the set-up bus.
module ipk_proto_scalar
  import ipk_pkg::*;
#(
    parameter type cfg_t = ipk_pkg::cfg_wr_t,
    parameter type scalar_req_t = ipk_pkg::scalar_req_t,
    parameter type scalar_rsp_t = ipk_pkg::scalar_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Curve set-up bus
    input logic cfg_valid_i,
    input cfg_t cfg_i,

    // Chunk loads from ipk_proto
    input logic                         load_valid_i,
    input logic                         load_public_i,
    input logic                         load_bank_i,
    input logic   [ScalarChunkBits-1:0] load_chunk_i,
    input chunk_t                       load_data_i,
    input chunk_t                       load_mask_i,

    // Sequencer access
    input  scalar_req_t scalar_req_i,
    output scalar_rsp_t scalar_rsp_o
);

  localparam int unsigned ExponentBits = ElemBits;
  localparam int unsigned WindowCount = ExponentBits / WindowBits;

  typedef logic [ScalarBits-1:0] bank_t;
  typedef logic [ExponentBits-1:0] exponent_t;

  bank_t share0_q;
  bank_t share1_q;
  exponent_t exponent_p_q;
  exponent_t exponent_n_q;
  logic borrow_p_q;
  logic borrow_n_q;
  scalar_rsp_t rsp_q, rsp_d;

  // Chunk loads
  chunk_t load_share0;
  chunk_t load_share1;

  assign load_share0 = load_public_i ? load_data_i : load_mask_i;
  assign load_share1 = load_public_i ? load_data_i : (load_data_i ^ load_mask_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share0_q <= '0;
      share1_q <= '0;
    end else if (clear_i) begin
      share0_q <= '0;
      share1_q <= '0;
    end else if (load_valid_i) begin
      if (load_public_i) begin
        if (load_bank_i) begin
          share1_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_share1;
        end else begin
          share0_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_share0;
        end
      end else begin
        share0_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_share0;
        share1_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_share1;
      end
    end
  end

  // Inversion exponents
  // Words of p and n arrive in ascending order, so one borrow flop per modulus forms
  // p - 2 and n - 2 as they pass. Word 0 subtracts 2 and starts the chain.
  word_t cfg_word;
  logic [WordBits:0] difference;
  logic cfg_p;
  logic cfg_n;
  logic borrow_in;

  assign cfg_p = cfg_valid_i && cfg_i.sel == CfgModP;
  assign cfg_n = cfg_valid_i && cfg_i.sel == CfgModN;
  assign cfg_word = cfg_i.data;
  assign borrow_in = (cfg_i.sel == CfgModP) ? borrow_p_q : borrow_n_q;

  always_comb begin
    if (cfg_i.index == '0) begin
      difference = {1'b0, cfg_word} - (WordBits + 1)'(2);
    end else begin
      difference = {1'b0, cfg_word} - (WordBits + 1)'(borrow_in);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_p_q <= '0;
      exponent_n_q <= '0;
      borrow_p_q   <= 1'b0;
      borrow_n_q   <= 1'b0;
    end else if (clear_i) begin
      exponent_p_q <= '0;
      exponent_n_q <= '0;
      borrow_p_q   <= 1'b0;
      borrow_n_q   <= 1'b0;
    end else begin
      if (cfg_valid_i && cfg_i.sel == CfgMode) begin
        exponent_p_q <= '0;
        exponent_n_q <= '0;
      end
      if (cfg_p) begin
        exponent_p_q[cfg_i.index*WordBits+:WordBits] <= difference[WordBits-1:0];
        borrow_p_q <= difference[WordBits];
      end
      if (cfg_n) begin
        exponent_n_q[cfg_i.index*WordBits+:WordBits] <= difference[WordBits-1:0];
        borrow_n_q <= difference[WordBits];
      end
    end
  end

  // Bit access
  logic [LoopBits-1:0] index;
  logic [LoopBits-1:0] index_next;
  logic next_valid;
  logic window_valid;
  logic [WindowBits-1:0] window_p;
  logic [WindowBits-1:0] window_n;

  assign index = scalar_req_i.index;
  assign index_next = index + 1'b1;
  assign next_valid = (index != '1);
  assign window_valid = (32'(index) < WindowCount);
  assign window_p = window_valid ? exponent_p_q[index*WindowBits+:WindowBits] : '0;
  assign window_n = window_valid ? exponent_n_q[index*WindowBits+:WindowBits] : '0;

  always_comb begin
    rsp_d = '0;
    unique case (scalar_req_i.mode)
      ScalarBit: begin
        rsp_d.share0 = share0_q[index];
        rsp_d.share1 = share1_q[index];
      end
      ScalarLadder: begin
        rsp_d.share0 = share0_q[index] ^ (next_valid && share0_q[index_next]);
        rsp_d.share1 = share1_q[index] ^ (next_valid && share1_q[index_next]);
      end
      PublicPair: begin
        rsp_d.public_bits = WindowBits'({share1_q[index], share0_q[index]});
      end
      ExponentP: begin
        rsp_d.public_bits = window_p;
      end
      ExponentN: begin
        rsp_d.public_bits = window_n;
      end
      default: begin
        rsp_d = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign scalar_rsp_o = rsp_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid_i && (cfg_i.sel inside {
                   CfgModP, CfgModN}) |-> 32'(cfg_i.index) < MaxWords)
  else $error("modulus word index out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid_i |-> !$isunknown(
      {load_public_i, load_bank_i, load_chunk_i}
  ))
  else $error("scalar load with unknown control");
`endif

endmodule
