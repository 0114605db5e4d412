// Block lengths and context-window checks of the job in the scheduler front end.
// The curve table, operand and result lengths follow from the operation and the word counts,
// and are held from the range step on for the checks and the read commands. Every range is
// tested as [base, limit) one bit wider than the address, so a block that wraps the address
// space fails.
module ipk_sched_range
  import ipk_pkg::*;
#(
    parameter type ring_cfg_t = ipk_pkg::ring_cfg_t,
    parameter type window_t = dma_window_t,
    parameter type job_t = sched_job_t,
    localparam int unsigned WordsBits = DmaWordsBits
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  job_t                      job_i,
    input  ring_cfg_t                 cfg_i,
    input  window_t                   window_i,
    input  logic                      loaded_i,
    input  logic                      binary_i,
    input  logic                      key_in_slot_i,
    input  axi_addr_t                 curve_addr_i,
    input  axi_addr_t                 operand_addr_i,
    input  logic                      load_i,
    output logic      [WordsBits-1:0] table_words_o,
    output logic      [WordsBits-1:0] operand_words_o,
    output logic      [WordsBits-1:0] rom_length_o,
    output logic                      ring_inside_o,
    output logic                      queue_inside_o,
    output logic                      header_inside_o,
    output logic                      table_inside_o,
    output logic                      operand_inside_o,
    output logic                      result_inside_o
);

  localparam int unsigned ByteLengthBits = AxiAddrBits + 1;

  typedef logic [WordsBits-1:0] dma_words_t;
  typedef logic [ByteLengthBits-1:0] wide_addr_t;

  function automatic logic in_window(window_t window, axi_addr_t addr, wide_addr_t bytes);
    wide_addr_t end_addr;
    end_addr = {1'b0, addr} + bytes;
    return addr >= window.base && end_addr <= {1'b0, window.limit};
  endfunction

  function automatic wide_addr_t word_bytes(dma_words_t words);
    return wide_addr_t'({words, 3'b000});
  endfunction

  // Block lengths from the word counts
  dma_words_t wp;
  dma_words_t wn;
  dma_words_t wd;
  dma_words_t table_words;
  dma_words_t operand_words;
  dma_words_t result_words;

  assign wp = dma_words_t'(job_i.words_p);
  assign wn = dma_words_t'(job_i.words_n);
  assign wd = dma_words_t'(job_i.digest_words);

  assign rom_length_o = binary_i ? dma_words_t'(2) + (wp << 2) + wn :
      dma_words_t'(2) + (wp << 2) + wp + wn;

  always_comb begin
    table_words   = loaded_i ? rom_length_o : '0;
    operand_words = '0;
    result_words  = '0;
    unique case (job_i.op)
      OpEcdsaSign: begin
        operand_words = key_in_slot_i ? wd : wd + wn;
        result_words  = wn << 1;
      end
      OpEcdsaVerify: operand_words = wd + (wn << 1) + (wp << 1);
      OpEcdh: begin
        operand_words = key_in_slot_i ? wp << 1 : (wp << 1) + wn;
        result_words  = wp;
      end
      OpKeyGen: result_words = wp << 1;
      OpKeyLoad: begin
        operand_words = wn;
        result_words  = wp << 1;
      end
      OpPointMul: begin
        operand_words = (wp << 1) + wn;
        result_words  = wp << 1;
      end
      OpEddsaVerify: operand_words = (wn << 1) + (wp << 2);
      default: begin
      end
    endcase
  end

  // Held lengths
  dma_words_t table_words_q;
  dma_words_t operand_words_q;
  dma_words_t result_words_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      table_words_q   <= '0;
      operand_words_q <= '0;
      result_words_q  <= '0;
    end else if (load_i) begin
      table_words_q   <= table_words;
      operand_words_q <= operand_words;
      result_words_q  <= result_words;
    end
  end

  assign table_words_o   = table_words_q;
  assign operand_words_o = operand_words_q;

  // Ring and queue
  wide_addr_t ring_bytes;
  wide_addr_t queue_bytes;

  assign ring_bytes = wide_addr_t'(64) << cfg_i.size;
  assign queue_bytes = wide_addr_t'(16) << cfg_i.size;
  assign ring_inside_o = in_window(window_i, cfg_i.ring_base, ring_bytes);
  assign queue_inside_o = in_window(window_i, cfg_i.cq_base, queue_bytes);

  // Job ranges
  assign header_inside_o = in_window(window_i, curve_addr_i, word_bytes(dma_words_t'(1)));
  assign table_inside_o = table_words_q == '0 || in_window(
      window_i, curve_addr_i, word_bytes(table_words_q)
  );
  assign operand_inside_o = operand_words_q == '0 || in_window(
      window_i, operand_addr_i, word_bytes(operand_words_q)
  );
  assign result_inside_o = result_words_q == '0 || in_window(
      window_i, job_i.result_addr, word_bytes(result_words_q)
  );

  // Only the ring geometry and the word counts are read here
  logic unused_fields;

  assign unused_fields = ^{job_i, cfg_i};

`ifndef SYNTHESIS
  // A job with word counts in range fits the bank layout. An EdDSA verification has no result,
  // so its operand block may run on into the result area.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i && job_i.status == StatusOk && job_i.words_p <= word_count_t'(MaxWords) &&
      job_i.words_n <= word_count_t'(MaxWords) && job_i.digest_words <= word_count_t'(MaxWords)
      |=> table_words_q <= dma_words_t'(StageCurveWords) &&
      operand_words_q <= dma_words_t'(StageOperandWords + StageResultWords) &&
      (operand_words_q <= dma_words_t'(StageOperandWords) || result_words_q == '0) &&
      result_words_q <= dma_words_t'(StageResultWords))
  else $error("block lengths past the bank layout");
`endif

endmodule
