// Resets in mid-traffic and the first access after reset, bound into ipk_top
module ipk_top_cover #(
    parameter int unsigned NumCores = 4
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                rst_n,
    input logic                s_axil_awvalid,
    input logic                s_axil_wvalid,
    input logic                s_axil_arvalid,
    input logic                s_axil_bvalid,
    input logic                s_axil_rvalid,
    input logic                m_axi_arvalid,
    input logic                m_axi_rvalid,
    input logic                m_axi_awvalid,
    input logic                m_axi_wvalid,
    input logic                m_axi_bvalid,
    input logic                ent_valid_i,
    input logic                key_sweep,
    input logic [NumCores-1:0] core_busy_raw
);

  // These flops are not reset, because they must keep what the block did before a reset.
  // They start at zero, so power-on is not counted as a reset under traffic.
  logic running_q = 1'b0;
  logic register_q = 1'b0;
  logic read_q = 1'b0;
  logic write_q = 1'b0;
  logic entropy_q = 1'b0;
  logic sweep_q = 1'b0;
  logic busy_q = 1'b0;
  logic block_reset_q = 1'b0;
  logic reset_hit;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni;
    register_q <= s_axil_awvalid || s_axil_wvalid || s_axil_arvalid || s_axil_bvalid || s_axil_rvalid;
    read_q <= m_axi_arvalid || m_axi_rvalid;
    write_q <= m_axi_awvalid || m_axi_wvalid || m_axi_bvalid;
    entropy_q <= ent_valid_i;
    sweep_q <= key_sweep;
    busy_q <= |core_busy_raw;
    block_reset_q <= !rst_n;
  end

  assign reset_hit = !rst_ni && running_q;

  // Reset against traffic
  reset_register_access :
  cover property (@(posedge clk_i) reset_hit && register_q);
  reset_memory_read :
  cover property (@(posedge clk_i) reset_hit && read_q);
  reset_memory_write :
  cover property (@(posedge clk_i) reset_hit && write_q);
  reset_entropy :
  cover property (@(posedge clk_i) reset_hit && entropy_q);
  reset_key_sweep :
  cover property (@(posedge clk_i) reset_hit && sweep_q);
  reset_cores_busy :
  cover property (@(posedge clk_i) reset_hit && busy_q);

  // First cycle after the block leaves reset
  access_after_reset :
  cover property (@(posedge clk_i) rst_n && block_reset_q && (s_axil_awvalid || s_axil_arvalid));

endmodule

bind ipk_top ipk_top_cover #(.NumCores(NumCores)) u_top_cover (.*);
