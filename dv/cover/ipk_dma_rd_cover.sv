// Read slots of the bus manager, bound into ipk_dma_rd
module ipk_dma_rd_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [3:0] used,
    input logic       burst_valid_i
);

  reads_outstanding_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) used == 4'd8);
  reads_outstanding_8_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni) used == 4'd8 && burst_valid_i);

endmodule

bind ipk_dma_rd ipk_dma_rd_cover u_rd_cover (.*);
