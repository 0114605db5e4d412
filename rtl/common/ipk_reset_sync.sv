// Reset synchronizer: asynchronous assert, synchronous release
module ipk_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [Stages-1:0] chain;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chain <= '0;
    end else begin
      chain <= {chain[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = chain[Stages-1];

endmodule
