// Single-port RAM wrapper, one-cycle read latency.
// The ASIC build maps the supported shapes onto IHP SG13G2 1P macros.
module ipk_ram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     enable_i,
    input  logic                     write_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

`ifdef IPK_ASIC
  if (Depth == 256 && Width == 64) begin : g_macro_256x64
    RM_IHPSG13_1P_256x64_c2_bm_bist u_macro (
        .A_CLK(clk_i),
        .A_MEN(enable_i),
        .A_WEN(write_i),
        .A_REN(!write_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM({Width{1'b1}}),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (Depth == 512 && Width == 64) begin : g_macro_512x64
    RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
        .A_CLK(clk_i),
        .A_MEN(enable_i),
        .A_WEN(write_i),
        .A_REN(!write_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM({Width{1'b1}}),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else begin : g_unsupported
    $error("ipk_ram_1p: no SG13G2 macro for this shape");
  end
`else
  logic [Width-1:0] storage[Depth];

  always_ff @(posedge clk_i) begin
    if (enable_i) begin
      if (write_i) begin
        storage[addr_i] <= wdata_i;
      end else begin
        rdata_o <= storage[addr_i];
      end
    end
  end
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) enable_i |-> !$isunknown({write_i, addr_i}))
  else $error("ram access with unknown control");
`endif

endmodule
