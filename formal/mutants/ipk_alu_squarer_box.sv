// Empty stand-in for the squarer, read as a black box in equivalence runs
module ipk_alu_squarer
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    localparam int unsigned Bits = Cfg.max_words * WordBits
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               zeroize_i,
    input  logic               load_i,
    input  logic    [Bits-1:0] operand_i,
    input  logic    [Bits-1:0] low_mask_i,
    input  degree_t            shift_i      [4],
    input  degree_t            term_degree_i[4],
    input  logic    [     3:0] term_enable_i,
    output logic    [Bits-1:0] square_o
);
endmodule
