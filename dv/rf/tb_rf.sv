// Register-file harness top: every input passes through a flop on clk_i
module tb_rf
  import ipk_pkg::*;
(
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               zeroize_d,
    input  logic         [1:0] rd_valid_d,
    input  rf_addr_t           rd0_addr_d,
    input  chunk_index_t       rd0_chunk_d,
    input  rf_addr_t           rd1_addr_d,
    input  chunk_index_t       rd1_chunk_d,
    input  logic         [1:0] wr_valid_d,
    input  rf_addr_t           wr0_addr_d,
    input  chunk_index_t       wr0_chunk_d,
    input  logic         [3:0] wr0_enable_d,
    input  chunk_t             wr0_data_d,
    input  rf_addr_t           wr1_addr_d,
    input  chunk_index_t       wr1_chunk_d,
    input  logic         [3:0] wr1_enable_d,
    input  chunk_t             wr1_data_d,
    output chunk_t             rd0_data_o,
    output chunk_t             rd1_data_o
);

  logic zeroize_q;
  logic [1:0] rd_valid_q;
  logic [1:0] wr_valid_q;
  rf_rd_req_t rd_req_q[2];
  rf_wr_t wr_q[2];

  logic rd_valid[2];
  logic wr_valid[2];
  chunk_t rd_data[2];

  // Input flops, so write data changes on the same edge that writes it.
  // They have no reset, so a request can reach the register file in the
  // first cycle after its reset ends.
  always_ff @(posedge clk_i) begin
    zeroize_q  <= zeroize_d;
    rd_valid_q <= rd_valid_d;
    wr_valid_q <= wr_valid_d;
  end

  always_ff @(posedge clk_i) begin
    rd_req_q[0] <= '{addr: rd0_addr_d, chunk: rd0_chunk_d};
    rd_req_q[1] <= '{addr: rd1_addr_d, chunk: rd1_chunk_d};
    wr_q[0] <= '{
        addr: wr0_addr_d,
        chunk: wr0_chunk_d,
        word_enable: wr0_enable_d,
        data: wr0_data_d
    };
    wr_q[1] <= '{
        addr: wr1_addr_d,
        chunk: wr1_chunk_d,
        word_enable: wr1_enable_d,
        data: wr1_data_d
    };
  end

  assign rd_valid[0] = rd_valid_q[0];
  assign rd_valid[1] = rd_valid_q[1];
  assign wr_valid[0] = wr_valid_q[0];
  assign wr_valid[1] = wr_valid_q[1];

  ipk_rf dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .zeroize_i (zeroize_q),
      .rd_valid_i(rd_valid),
      .rd_req_i  (rd_req_q),
      .rd_data_o (rd_data),
      .wr_valid_i(wr_valid),
      .wr_i      (wr_q)
  );

  assign rd0_data_o = rd_data[0];
  assign rd1_data_o = rd_data[1];

endmodule
