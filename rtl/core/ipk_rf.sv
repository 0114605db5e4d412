// Operand register file of one core. Every element is nine 64-bit words in
// flip-flops, read and written in 256-bit chunks (chunk 2 holds word 8 only).
// Each word has its own clock gate, so a write clocks exactly the words it
// names and the rest keep their value without a hold multiplexer. Reads are
// registered and see the value from before any write on the same edge.
module ipk_rf
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type rd_req_t = rf_rd_req_t,
    parameter type wr_t = rf_wr_t
) (
    input  logic    clk_i,
    input  logic    rst_ni,
    input  logic    zeroize_i,
    input  logic    rd_valid_i[2],
    input  rd_req_t rd_req_i  [2],
    output chunk_t  rd_data_o [2],
    input  logic    wr_valid_i[2],
    input  wr_t     wr_i      [2]
);

  localparam int unsigned Ports = 2;
  localparam int unsigned Entries = Cfg.rf_entries;
  localparam int unsigned Words = Cfg.max_words;
  localparam int unsigned Chunks = (Words + ChunkWords - 1) / ChunkWords;
  localparam int unsigned AddrBits = $clog2(Entries);

  word_t storage[Entries][Words];

  // Write decode per port
  logic [Entries-1:0] entry_hit[Ports];
  logic [Words-1:0] word_hit[Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_write_decode
    for (genvar e = 0; e < Entries; e++) begin : g_entry
      assign entry_hit[p][e] = wr_valid_i[p] && (wr_i[p].addr == AddrBits'(e));
    end
    for (genvar w = 0; w < Words; w++) begin : g_word
      assign word_hit[p][w] = (wr_i[p].chunk == ChunkIndexBits'(w / ChunkWords))
          && wr_i[p].word_enable[w%ChunkWords];
    end
  end

  // Write data is cleared once per port during zeroize, so every word loads
  // zero whichever port its select names and needs only a two-way select.
  chunk_t write_data[Ports];

  for (genvar p = 0; p < Ports; p++) begin : g_write_data
    assign write_data[p] = zeroize_i ? '0 : wr_i[p].data;
  end

  // Storage words
  for (genvar e = 0; e < Entries; e++) begin : g_entry
    for (genvar w = 0; w < Words; w++) begin : g_word
      logic  write0;
      logic  write1;
      logic  gated_clk;
      word_t next_value;
      word_t value;

      assign write0 = entry_hit[0][e] && word_hit[0][w];
      assign write1 = entry_hit[1][e] && word_hit[1][w];
      assign next_value = write_data[write1][(w%ChunkWords)*WordBits+:WordBits];

      ipk_clock_gate u_gate (
          .clk_i        (clk_i),
          .enable_i     (zeroize_i || write0 || write1),
          .test_enable_i(1'b0),
          .gated_clk_o  (gated_clk)
      );

      always_ff @(posedge gated_clk or negedge rst_ni) begin
        if (!rst_ni) begin
          value <= '0;
        end else begin
          value <= next_value;
        end
      end

      assign storage[e][w] = value;
    end
  end

  // Read ports
  for (genvar p = 0; p < Ports; p++) begin : g_read
    logic gated_clk;
    chunk_t chunks[Chunks];
    chunk_t next_data;
    chunk_t data;

    always_comb begin
      for (int c = 0; c < Chunks; c++) begin
        chunks[c] = '0;
        for (int i = 0; i < ChunkWords; i++) begin
          if (c * ChunkWords + i < Words) begin
            chunks[c][i*WordBits+:WordBits] = storage[rd_req_i[p].addr][c*ChunkWords+i];
          end
        end
      end
    end

    always_comb begin
      next_data = '0;
      if (!zeroize_i) begin
        for (int c = 0; c < Chunks; c++) begin
          if (rd_req_i[p].chunk == ChunkIndexBits'(c)) begin
            next_data = chunks[c];
          end
        end
      end
    end

    ipk_clock_gate u_gate (
        .clk_i        (clk_i),
        .enable_i     (zeroize_i || rd_valid_i[p]),
        .test_enable_i(1'b0),
        .gated_clk_o  (gated_clk)
    );

    always_ff @(posedge gated_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        data <= '0;
      end else begin
        data <= next_data;
      end
    end

    assign rd_data_o[p] = data;
  end

`ifndef SYNTHESIS
  logic [Words-1:0] both_write[Entries];

  for (genvar e = 0; e < Entries; e++) begin : g_overlap
    assign both_write[e] = {Words{entry_hit[0][e] && entry_hit[1][e]}} & word_hit[0] & word_hit[1];

    assert property (@(posedge clk_i) disable iff (!rst_ni) both_write[e] == '0)
    else $error("both write ports on one word of entry %0d", e);
  end

  for (genvar p = 0; p < Ports; p++) begin : g_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) wr_valid_i[p] |-> !$isunknown(
        {wr_i[p].addr, wr_i[p].chunk, wr_i[p].word_enable}
    ) && (wr_i[p].chunk < ChunkIndexBits'(Chunks)))
    else $error("bad write request on port %0d", p);

    assert property (@(posedge clk_i) disable iff (!rst_ni) rd_valid_i[p] |-> !$isunknown(
        rd_req_i[p]
    ) && (rd_req_i[p].chunk < ChunkIndexBits'(Chunks)))
    else $error("bad read request on port %0d", p);
  end

  assert property (@(posedge clk_i) !$isunknown(
      {zeroize_i, wr_valid_i[0], wr_valid_i[1], rd_valid_i[0], rd_valid_i[1]}
  ))
  else $error("unknown register-file control");
`endif

endmodule
