// Stand-in for the RAM wrapper in the key-slot proof. The read data is a free input of
// the harness, which constrains it for the one word it tracks.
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

  assign rdata_o = Width'(ipk_keys_check.ram_rdata_i);

endmodule
