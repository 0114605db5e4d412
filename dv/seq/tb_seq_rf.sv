// Register file model for the sequencer testbench
module tb_seq_rf
  import ipk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rd0_valid_i,
    input  rf_rd_req_t rd0_i,
    output chunk_t     rd0_data_o,
    input  logic       rd1_valid_i,
    input  rf_rd_req_t rd1_i,
    output chunk_t     rd1_data_o,
    input  logic       wr0_valid_i,
    input  rf_wr_t     wr0_i,
    input  logic       wr1_valid_i,
    input  rf_wr_t     wr1_i
);

  localparam int unsigned Words = MaxWords;

  logic [3*ChunkBits-1:0] storage[IpkCfg.rf_entries];

  function automatic chunk_t read_chunk(rf_rd_req_t req);
    logic [3*ChunkBits-1:0] value;
    value = storage[req.addr];
    for (int w = Words; w < 3 * ChunkWords; w++) begin
      value[w*WordBits+:WordBits] = '0;
    end
    return value[req.chunk*ChunkBits+:ChunkBits];
  endfunction

  always_ff @(posedge clk_i) begin
    if (rd0_valid_i) begin
      rd0_data_o <= read_chunk(rd0_i);
    end
    if (rd1_valid_i) begin
      rd1_data_o <= read_chunk(rd1_i);
    end
    for (int w = 0; w < ChunkWords; w++) begin
      if (wr0_valid_i && wr0_i.word_enable[w]) begin
        storage[wr0_i.addr][(wr0_i.chunk*ChunkWords+w)*WordBits+:WordBits]
            <= wr0_i.data[w*WordBits+:WordBits];
      end
      if (wr1_valid_i && wr1_i.word_enable[w]) begin
        storage[wr1_i.addr][(wr1_i.chunk*ChunkWords+w)*WordBits+:WordBits]
            <= wr1_i.data[w*WordBits+:WordBits];
      end
    end
  end

endmodule
