// Empty stand-in for the RAM wrapper, read as a black box in equivalence runs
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
endmodule
