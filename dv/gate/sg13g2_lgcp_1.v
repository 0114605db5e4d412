// Clock gate cell for the netlist test in Verilator, which does not take the latch primitive
// of the PDK's model. Its Liberty cell has no function that Yosys could read.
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
