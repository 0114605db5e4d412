// Elaboration and lint harness for the shared pieces
module ipk_common
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic push_valid_i,
    output logic push_ready_o,
    input word_t push_data_i,
    output logic pop_valid_o,
    input logic pop_ready_i,
    output word_t pop_data_o,
    input logic ram_enable_i,
    input logic ram_write_i,
    input logic [7:0] ram_addr_i,
    output word_t ram_rdata_o,
    input logic gate_enable_i,
    output logic gated_clk_o,
    output logic rst_no,
    output logic [2:0] count_o
);

  ipk_fifo #(
      .entry_t(word_t),
      .Depth  (4)
  ) u_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready_o),
      .push_data_i (push_data_i),
      .pop_valid_o (pop_valid_o),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data_o),
      .count_o     (count_o)
  );

  ipk_ram_1p #(
      .Depth(256),
      .Width(64)
  ) u_ram (
      .clk_i   (clk_i),
      .enable_i(ram_enable_i),
      .write_i (ram_write_i),
      .addr_i  (ram_addr_i),
      .wdata_i (push_data_i),
      .rdata_o (ram_rdata_o)
  );

  ipk_clock_gate u_gate (
      .clk_i        (clk_i),
      .enable_i     (gate_enable_i),
      .test_enable_i(1'b0),
      .gated_clk_o  (gated_clk_o)
  );

  ipk_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

endmodule
