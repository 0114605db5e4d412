// Integrated clock gate wrapper
module ipk_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic gated_clk_o
);

`ifdef IPK_ASIC
  sg13g2_lgcp_1 u_cell (
      .GCLK(gated_clk_o),
      .CLK (clk_i),
      .GATE(enable_i | test_enable_i)
  );
`else
  logic enable_latched;

  // Latch is transparent while the clock is low, as in the library cell
  always_latch begin
    if (!clk_i) begin
      enable_latched = enable_i | test_enable_i;
    end
  end

  assign gated_clk_o = clk_i & enable_latched;
`endif

endmodule
