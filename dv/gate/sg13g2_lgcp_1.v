// Clock gate cell for the Verilator netlist test. The PDK's model is a latch primitive, which
// Verilator does not take, and its Liberty cell has no function for Yosys.
module sg13g2_lgcp_1 (
    input  GATE,
    input  CLK,
    output GCLK
);
  reg enable;

  // Transparent while the clock is low
  always @(*) begin
    if (!CLK) enable = GATE;
  end

  assign GCLK = CLK & enable;
endmodule
