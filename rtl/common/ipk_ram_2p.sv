// Two-port RAM wrapper, one write port and one read port, one-cycle read latency.
// The ASIC build places one IHP SG13G2 2P macro per 32-bit column.
module ipk_ram_2p #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     write_enable_i,
    input  logic [$clog2(Depth)-1:0] write_addr_i,
    input  logic [        Width-1:0] write_data_i,
    input  logic                     read_enable_i,
    input  logic [$clog2(Depth)-1:0] read_addr_i,
    output logic [        Width-1:0] read_data_o
);

`ifdef IPK_ASIC
  localparam int unsigned ColumnBits = 32;
  localparam int unsigned Columns = Width / ColumnBits;

  // Smallest macro depth that holds the array, unused rows tied off
  localparam int unsigned MacroDepth = (Depth <= 64) ? 64 : (Depth <= 256) ? 256 :
      (Depth <= 512) ? 512 : 1024;
  localparam int unsigned MacroAddrBits = $clog2(MacroDepth);

  logic [MacroAddrBits-1:0] macro_write_addr;
  logic [MacroAddrBits-1:0] macro_read_addr;

  assign macro_write_addr = MacroAddrBits'(write_addr_i);
  assign macro_read_addr  = MacroAddrBits'(read_addr_i);

  if (Width % ColumnBits != 0 || Depth > 1024) begin : g_unsupported
    $error("ipk_ram_2p: no SG13G2 2P macro arrangement for this shape");
  end

  for (genvar column = 0; column < Columns; column++) begin : g_column
    logic [ColumnBits-1:0] unused_a_dout;

    if (MacroDepth == 64) begin : g_macro_64x32
      RM_IHPSG13_2P_64x32_c2 u_macro (
          .A_CLK (clk_i),
          .A_MEN (write_enable_i),
          .A_WEN (write_enable_i),
          .A_REN (1'b0),
          .A_ADDR(macro_write_addr),
          .A_DIN (write_data_i[column*ColumnBits+:ColumnBits]),
          .A_DLY (1'b1),
          .A_DOUT(unused_a_dout),
          .B_CLK (clk_i),
          .B_MEN (read_enable_i),
          .B_WEN (1'b0),
          .B_REN (read_enable_i),
          .B_ADDR(macro_read_addr),
          .B_DIN ('0),
          .B_DLY (1'b1),
          .B_DOUT(read_data_o[column*ColumnBits+:ColumnBits])
      );
    end else if (MacroDepth == 256) begin : g_macro_256x32
      RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (write_enable_i),
          .A_WEN      (write_enable_i),
          .A_REN      (1'b0),
          .A_ADDR     (macro_write_addr),
          .A_DIN      (write_data_i[column*ColumnBits+:ColumnBits]),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_a_dout),
          .A_BM       ({ColumnBits{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk_i),
          .B_MEN      (read_enable_i),
          .B_WEN      (1'b0),
          .B_REN      (read_enable_i),
          .B_ADDR     (macro_read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data_o[column*ColumnBits+:ColumnBits]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end else if (MacroDepth == 512) begin : g_macro_512x32
      RM_IHPSG13_2P_512x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (write_enable_i),
          .A_WEN      (write_enable_i),
          .A_REN      (1'b0),
          .A_ADDR     (macro_write_addr),
          .A_DIN      (write_data_i[column*ColumnBits+:ColumnBits]),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_a_dout),
          .A_BM       ({ColumnBits{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk_i),
          .B_MEN      (read_enable_i),
          .B_WEN      (1'b0),
          .B_REN      (read_enable_i),
          .B_ADDR     (macro_read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data_o[column*ColumnBits+:ColumnBits]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end else begin : g_macro_1024x32
      RM_IHPSG13_2P_1024x32_c2_bm_bist u_macro (
          .A_CLK      (clk_i),
          .A_MEN      (write_enable_i),
          .A_WEN      (write_enable_i),
          .A_REN      (1'b0),
          .A_ADDR     (macro_write_addr),
          .A_DIN      (write_data_i[column*ColumnBits+:ColumnBits]),
          .A_DLY      (1'b1),
          .A_DOUT     (unused_a_dout),
          .A_BM       ({ColumnBits{1'b1}}),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0),
          .B_CLK      (clk_i),
          .B_MEN      (read_enable_i),
          .B_WEN      (1'b0),
          .B_REN      (read_enable_i),
          .B_ADDR     (macro_read_addr),
          .B_DIN      ('0),
          .B_DLY      (1'b1),
          .B_DOUT     (read_data_o[column*ColumnBits+:ColumnBits]),
          .B_BM       ('0),
          .B_BIST_CLK (1'b0),
          .B_BIST_EN  (1'b0),
          .B_BIST_MEN (1'b0),
          .B_BIST_WEN (1'b0),
          .B_BIST_REN (1'b0),
          .B_BIST_ADDR('0),
          .B_BIST_DIN ('0),
          .B_BIST_BM  ('0)
      );
    end
  end
`else
  logic [Width-1:0] storage[Depth];

  always_ff @(posedge clk_i) begin
    if (write_enable_i) begin
      storage[write_addr_i] <= write_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_enable_i) begin
      read_data_o <= storage[read_addr_i];
    end
  end
`endif

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) write_enable_i |-> !$isunknown(write_addr_i))
  else $error("ram write with unknown address");
  assert property (@(posedge clk_i) read_enable_i |-> !$isunknown(read_addr_i))
  else $error("ram read with unknown address");

  // The macros have no collision logic, so a read of the row being written is undefined
  assert property (@(posedge clk_i) !(write_enable_i && read_enable_i &&
                                      write_addr_i == read_addr_i))
  else $error("ram read and write of one row in one cycle");
`endif

endmodule
