// Gate-level reset check: every input is held at 0, and the control outputs are sampled
// on each clock edge after reset is released
`timescale 1ns / 10ps
module tb_reset_x;
  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 1200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;

  wire s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid;
  wire [1:0] s_axil_bresp, s_axil_rresp;
  wire [31:0] s_axil_rdata;
  wire m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready;
  wire [3:0] m_axi_awid, m_axi_arid, m_axi_awcache, m_axi_arcache;
  wire [39:0] m_axi_awaddr, m_axi_araddr;
  wire [7:0] m_axi_awlen, m_axi_arlen, m_axi_wstrb;
  wire [2:0] m_axi_awsize, m_axi_arsize, m_axi_awprot, m_axi_arprot;
  wire [1:0] m_axi_awburst, m_axi_arburst;
  wire [63:0] m_axi_wdata;
  wire ent_ready_o, irq_o;

  ipk_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .s_axil_awvalid(1'b0),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr(16'd0),
      .s_axil_awprot(3'd0),
      .s_axil_wvalid(1'b0),
      .s_axil_wready(s_axil_wready),
      .s_axil_wdata(32'd0),
      .s_axil_wstrb(4'd0),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(1'b0),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_arvalid(1'b0),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr(16'd0),
      .s_axil_arprot(3'd0),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(1'b0),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(1'b0),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(4'd0),
      .m_axi_bresp(2'd0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(4'd0),
      .m_axi_rdata(64'd0),
      .m_axi_rresp(2'd0),
      .m_axi_rlast(1'b0),
      .ent_valid_i(1'b0),
      .ent_ready_o(ent_ready_o),
      .ent_data_i(32'd0),
      .ent_health_fail_i(1'b0),
      .irq_o(irq_o)
  );

  // Handshakes and the interrupt, one bit each. WLAST is W payload, undefined while WVALID is low.
  localparam integer Controls = 12;
  wire [Controls-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arvalid,
    m_axi_rready,
    ent_ready_o,
    irq_o
  };
  reg [8*16-1:0] names[0:Controls-1];
  integer unknown[0:Controls-1];
  integer index;

  initial begin
    names[11] = "s_axil_awready";
    names[10] = "s_axil_wready";
    names[9]  = "s_axil_bvalid";
    names[8]  = "s_axil_arready";
    names[7]  = "s_axil_rvalid";
    names[6]  = "m_axi_awvalid";
    names[5]  = "m_axi_wvalid";
    names[4]  = "m_axi_bready";
    names[3]  = "m_axi_arvalid";
    names[2]  = "m_axi_rready";
    names[1]  = "ent_ready_o";
    names[0]  = "irq_o";
    for (index = 0; index < Controls; index = index + 1) unknown[index] = 0;
  end

  always #6.25 clk = ~clk;

  // Sample just before each rising edge once reset is released
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle == ResetCycles) rst_n = 1'b1;
    if (cycle > ResetCycles) begin
      for (index = 0; index < Controls; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) unknown[index] = unknown[index] + 1;
      end
    end
    if (cycle == ResetCycles + RunCycles) begin
      for (index = Controls - 1; index >= 0; index = index - 1) begin
        $display("control %0s value %b unknown_cycles %0d", names[index], control[index],
                 unknown[index]);
      end
      $display("cycles after reset %0d", RunCycles);
      $finish;
    end
  end
endmodule
