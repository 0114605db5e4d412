// AXI4 64-bit bus manager for the scheduler.
// Read and write commands run through separate window checks and burst splitters into
// independent read and write engines, so a write never waits behind a read.
module ipk_dma
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type cmd_t = dma_cmd_t,
    parameter type rd_data_t = dma_rd_data_t,
    parameter type wr_data_t = dma_wr_data_t,
    parameter type wr_rsp_t = dma_wr_rsp_t,
    parameter type window_t = dma_window_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  window_t  [  Cfg.num_contexts-1:0] windows_i,
    input  logic                              rd_cmd_valid_i,
    output logic                              rd_cmd_ready_o,
    input  cmd_t                              rd_cmd_i,
    output logic                              rd_data_valid_o,
    input  logic                              rd_data_ready_i,
    output rd_data_t                          rd_data_o,
    input  logic                              wr_cmd_valid_i,
    output logic                              wr_cmd_ready_o,
    input  cmd_t                              wr_cmd_i,
    input  logic                              wr_data_valid_i,
    output logic                              wr_data_ready_o,
    input  wr_data_t                          wr_data_i,
    output logic                              wr_rsp_valid_o,
    input  logic                              wr_rsp_ready_i,
    output wr_rsp_t                           wr_rsp_o,
    output logic                              m_axi_awvalid,
    input  logic                              m_axi_awready,
    output logic     [  Cfg.axi_id_width-1:0] m_axi_awid,
    output logic     [Cfg.axi_addr_width-1:0] m_axi_awaddr,
    output logic     [                   7:0] m_axi_awlen,
    output logic     [                   2:0] m_axi_awsize,
    output logic     [                   1:0] m_axi_awburst,
    output logic     [                   3:0] m_axi_awcache,
    output logic     [                   2:0] m_axi_awprot,
    output logic                              m_axi_wvalid,
    input  logic                              m_axi_wready,
    output logic     [       AxiDataBits-1:0] m_axi_wdata,
    output logic     [     AxiDataBits/8-1:0] m_axi_wstrb,
    output logic                              m_axi_wlast,
    input  logic                              m_axi_bvalid,
    output logic                              m_axi_bready,
    input  logic     [  Cfg.axi_id_width-1:0] m_axi_bid,
    input  logic     [                   1:0] m_axi_bresp,
    output logic                              m_axi_arvalid,
    input  logic                              m_axi_arready,
    output logic     [  Cfg.axi_id_width-1:0] m_axi_arid,
    output logic     [Cfg.axi_addr_width-1:0] m_axi_araddr,
    output logic     [                   7:0] m_axi_arlen,
    output logic     [                   2:0] m_axi_arsize,
    output logic     [                   1:0] m_axi_arburst,
    output logic     [                   3:0] m_axi_arcache,
    output logic     [                   2:0] m_axi_arprot,
    input  logic                              m_axi_rvalid,
    output logic                              m_axi_rready,
    input  logic     [  Cfg.axi_id_width-1:0] m_axi_rid,
    input  logic     [       AxiDataBits-1:0] m_axi_rdata,
    input  logic     [                   1:0] m_axi_rresp,
    input  logic                              m_axi_rlast
);

  // Read side
  logic rd_burst_valid;
  logic rd_burst_ready;
  dma_burst_t rd_burst;

  ipk_dma_split #(
      .Cfg     (Cfg),
      .cmd_t   (cmd_t),
      .window_t(window_t),
      .burst_t (dma_burst_t)
  ) u_rd_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .windows_i    (windows_i),
      .cmd_valid_i  (rd_cmd_valid_i),
      .cmd_ready_o  (rd_cmd_ready_o),
      .cmd_i        (rd_cmd_i),
      .burst_valid_o(rd_burst_valid),
      .burst_ready_i(rd_burst_ready),
      .burst_o      (rd_burst)
  );

  ipk_dma_rd #(
      .burst_t  (dma_burst_t),
      .rd_data_t(rd_data_t)
  ) u_rd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(rd_burst_valid),
      .burst_ready_o(rd_burst_ready),
      .burst_i      (rd_burst),
      .data_valid_o (rd_data_valid_o),
      .data_ready_i (rd_data_ready_i),
      .data_o       (rd_data_o),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Write side
  logic wr_burst_valid;
  logic wr_burst_ready;
  dma_burst_t wr_burst;

  ipk_dma_split #(
      .Cfg     (Cfg),
      .cmd_t   (cmd_t),
      .window_t(window_t),
      .burst_t (dma_burst_t)
  ) u_wr_split (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .windows_i    (windows_i),
      .cmd_valid_i  (wr_cmd_valid_i),
      .cmd_ready_o  (wr_cmd_ready_o),
      .cmd_i        (wr_cmd_i),
      .burst_valid_o(wr_burst_valid),
      .burst_ready_i(wr_burst_ready),
      .burst_o      (wr_burst)
  );

  ipk_dma_wr #(
      .burst_t  (dma_burst_t),
      .wr_data_t(wr_data_t),
      .wr_rsp_t (wr_rsp_t)
  ) u_wr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(wr_burst_valid),
      .burst_ready_o(wr_burst_ready),
      .burst_i      (wr_burst),
      .data_valid_i (wr_data_valid_i),
      .data_ready_o (wr_data_ready_o),
      .data_i       (wr_data_i),
      .rsp_valid_o  (wr_rsp_valid_o),
      .rsp_ready_i  (wr_rsp_ready_i),
      .rsp_o        (wr_rsp_o),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !rst_ni |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_rready && !m_axi_bready)
  else $error("dma AXI handshake signal active during reset");

  // Commands in flight, in the order they were taken, to check that each gets exactly one
  // response in that order
  localparam int unsigned OrderDepth = 16;
  localparam int unsigned OrderBits = $clog2(OrderDepth);

  typedef struct packed {
    logic [DmaTagBits-1:0]   tag;
    logic [DmaWordsBits-1:0] words;
  } order_t;

  order_t rd_order[OrderDepth];
  logic [DmaTagBits-1:0] wr_order[OrderDepth];
  logic [OrderBits:0] rd_order_push;
  logic [OrderBits:0] rd_order_pop;
  logic [OrderBits:0] wr_order_push;
  logic [OrderBits:0] wr_order_pop;
  logic [DmaWordsBits-1:0] rd_beat;
  order_t rd_expected;
  logic [DmaTagBits-1:0] wr_expected;
  logic rd_done;
  logic wr_done;

  assign rd_expected = rd_order[rd_order_pop[OrderBits-1:0]];
  assign wr_expected = wr_order[wr_order_pop[OrderBits-1:0]];
  assign rd_done = rd_data_valid_o && rd_data_ready_i && rd_data_o.last;
  assign wr_done = wr_rsp_valid_o && wr_rsp_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_order_push <= '0;
      rd_order_pop <= '0;
      wr_order_push <= '0;
      wr_order_pop <= '0;
      rd_beat <= '0;
    end else begin
      if (rd_cmd_valid_i && rd_cmd_ready_o) begin
        rd_order[rd_order_push[OrderBits-1:0]] <= '{tag: rd_cmd_i.tag, words: rd_cmd_i.words};
        rd_order_push <= rd_order_push + 1'b1;
      end
      if (rd_data_valid_o && rd_data_ready_i) begin
        rd_beat <= rd_data_o.last ? '0 : rd_beat + 1'b1;
      end
      if (rd_done) begin
        rd_order_pop <= rd_order_pop + 1'b1;
      end
      if (wr_cmd_valid_i && wr_cmd_ready_o) begin
        wr_order[wr_order_push[OrderBits-1:0]] <= wr_cmd_i.tag;
        wr_order_push <= wr_order_push + 1'b1;
      end
      if (wr_done) begin
        wr_order_pop <= wr_order_pop + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (OrderBits + 1)'(rd_order_push - rd_order_pop) < (OrderBits + 1)'(OrderDepth) &&
                   (OrderBits + 1)'(wr_order_push - wr_order_pop) < (OrderBits + 1)'(OrderDepth))
  else $error("dma order record overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_o |->
                   rd_order_push != rd_order_pop && rd_data_o.tag == rd_expected.tag)
  else $error("dma read data out of command order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_o && !rd_data_o.bounds |->
                   rd_beat < rd_expected.words && (!rd_data_o.last || rd_beat + 1'b1 == rd_expected.words))
  else $error("dma read command did not return exactly its words");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_data_valid_o && rd_data_o.bounds |->
                   rd_data_o.last && rd_data_o.error)
  else $error("dma read bounds beat not last");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_rsp_valid_o |->
                   wr_order_push != wr_order_pop && wr_rsp_o.tag == wr_expected)
  else $error("dma write completion out of command order");
`endif

endmodule
