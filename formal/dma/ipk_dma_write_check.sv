// Write side of ipk_dma against an AXI4 subordinate and a client that follow their port rules.
// With DMA_BOUNDS the client has one command in flight and windows only narrow, so every AW
// and W beat belongs to the command in flight and a failed window check stays failed.
module ipk_dma_write_check
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dma_window_t  [1:0] windows_i,
    input logic               wr_cmd_valid_i,
    input dma_cmd_t           wr_cmd_i,
    input logic               wr_data_valid_i,
    input dma_wr_data_t       wr_data_i,
    input logic               wr_rsp_ready_i,

    input logic                 m_axi_awready,
    input logic                 m_axi_wready,
    input logic                 m_axi_bvalid,
    input logic [AxiIdBits-1:0] m_axi_bid,
    input logic [          1:0] m_axi_bresp
);

  logic wr_cmd_ready;
  logic wr_data_ready;
  logic wr_rsp_valid;
  dma_wr_rsp_t wr_rsp;
  logic m_axi_awvalid;
  logic [AxiIdBits-1:0] m_axi_awid;
  axi_addr_t m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_wvalid;
  logic [AxiDataBits-1:0] m_axi_wdata;
  logic [AxiDataBits/8-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bready;

  // Two contexts, the others closed
  dma_window_t [IpkCfg.num_contexts-1:0] windows;

  assign windows = {{(IpkCfg.num_contexts - 2) {dma_window_t'('0)}}, windows_i};

  ipk_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .windows_i      (windows),
      .rd_cmd_valid_i (1'b0),
      .rd_cmd_ready_o (),
      .rd_cmd_i       ('0),
      .rd_data_valid_o(),
      .rd_data_ready_i(1'b1),
      .rd_data_o      (),
      .wr_cmd_valid_i (wr_cmd_valid_i),
      .wr_cmd_ready_o (wr_cmd_ready),
      .wr_cmd_i       (wr_cmd_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data_i),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_ready_i (wr_rsp_ready_i),
      .wr_rsp_o       (wr_rsp),
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (),
      .m_axi_arready  (1'b0),
      .m_axi_arid     (),
      .m_axi_araddr   (),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_rvalid   (1'b0),
      .m_axi_rready   (),
      .m_axi_rid      ('0),
      .m_axi_rdata    ('0),
      .m_axi_rresp    ('0),
      .m_axi_rlast    (1'b0)
  );

  // Handshakes
  logic cmd_take;
  logic data_take;
  logic rsp_take;
  logic aw_take;
  logic w_take;
  logic b_take;

  assign cmd_take = wr_cmd_valid_i && wr_cmd_ready;
  assign data_take = wr_data_valid_i && wr_data_ready;
  assign rsp_take = wr_rsp_valid && wr_rsp_ready_i;
  assign aw_take = m_axi_awvalid && m_axi_awready;
  assign w_take = m_axi_wvalid && m_axi_wready;
  assign b_take = m_axi_bvalid && m_axi_bready;

  // Last cycle's stalls and windows, for the stability rules and the window checks
  logic aw_stall_q;
  logic [AxiIdBits-1:0] awid_q;
  axi_addr_t awaddr_q;
  logic [7:0] awlen_q;
  logic w_stall_q;
  logic [AxiDataBits-1:0] wdata_q;
  logic [AxiDataBits/8-1:0] wstrb_q;
  logic wlast_q;
  logic b_stall_q;
  logic [AxiIdBits-1:0] bid_q;
  logic [1:0] bresp_q;
  logic cmd_stall_q;
  dma_cmd_t cmd_q;
  logic data_stall_q;
  dma_wr_data_t data_q;
  logic rsp_stall_q;
  dma_wr_rsp_t rsp_q;
  dma_window_t [1:0] windows_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stall_q <= 1'b0;
      w_stall_q <= 1'b0;
      b_stall_q <= 1'b0;
      cmd_stall_q <= 1'b0;
      data_stall_q <= 1'b0;
      rsp_stall_q <= 1'b0;
    end else begin
      aw_stall_q <= m_axi_awvalid && !m_axi_awready;
      w_stall_q <= m_axi_wvalid && !m_axi_wready;
      b_stall_q <= m_axi_bvalid && !m_axi_bready;
      cmd_stall_q <= wr_cmd_valid_i && !wr_cmd_ready;
      data_stall_q <= wr_data_valid_i && !wr_data_ready;
      rsp_stall_q <= wr_rsp_valid && !wr_rsp_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    awid_q <= m_axi_awid;
    awaddr_q <= m_axi_awaddr;
    awlen_q <= m_axi_awlen;
    wdata_q <= m_axi_wdata;
    wstrb_q <= m_axi_wstrb;
    wlast_q <= m_axi_wlast;
    bid_q <= m_axi_bid;
    bresp_q <= m_axi_bresp;
    cmd_q <= wr_cmd_i;
    data_q <= wr_data_i;
    rsp_q <= wr_rsp;
    windows_q <= windows_i[1:0];
  end

  // Client model. Tags count the accepted commands, so the expected tag of the next
  // completion is the count of finished commands.
  logic [DmaTagBits-1:0] cmd_count;
  logic [DmaTagBits-1:0] done_count;
  logic [DmaTagBits-1:0] in_flight;

  assign in_flight = cmd_count - done_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_count  <= '0;
      done_count <= '0;
    end else begin
      if (cmd_take) begin
        cmd_count <= cmd_count + 1'b1;
      end
      if (rsp_take) begin
        done_count <= done_count + 1'b1;
      end
    end
  end

  // Subordinate model. AW lengths are kept in the order the addresses are presented, and a
  // response is owed for each burst with both its address and its last beat taken. At most
  // nine bursts are between AW and B, so four-bit counts do not wrap onto each other.
  logic aw_new;
  logic [3:0] aw_count;
  logic [3:0] aw_taken;
  logic [3:0] w_count;
  logic [3:0] b_count;
  logic [3:0] aw_length[16];
  logic [3:0] w_beat;
  logic [3:0] w_lead;

  assign aw_new = m_axi_awvalid && !aw_stall_q;
  assign w_lead = aw_count - w_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count <= '0;
      aw_taken <= '0;
      w_count  <= '0;
      b_count  <= '0;
      w_beat   <= '0;
      for (int burst = 0; burst < 16; burst++) begin
        aw_length[burst] <= '0;
      end
    end else begin
      if (aw_new) begin
        aw_count <= aw_count + 1'b1;
        aw_length[aw_count] <= m_axi_awlen[3:0];
      end
      if (aw_take) begin
        aw_taken <= aw_taken + 1'b1;
      end
      if (w_take) begin
        w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
        if (m_axi_wlast) begin
          w_count <= w_count + 1'b1;
        end
      end
      if (b_take) begin
        b_count <= b_count + 1'b1;
      end
    end
  end

  // Start in reset
  logic start = 1'b1;

  always_ff @(posedge clk_i) begin
    start <= 1'b0;
  end

  // Environment
  always_comb begin
    if (start) begin
      assume (!rst_ni);
    end

    // Client: commands and data held until taken, tags in order, two contexts
    assume (!cmd_stall_q || (wr_cmd_valid_i && wr_cmd_i == cmd_q));
    assume (!wr_cmd_valid_i || wr_cmd_i.tag == cmd_count);
    assume (!wr_cmd_valid_i || wr_cmd_i.context_id < 2);
    assume (!wr_cmd_valid_i || in_flight < 4'd15);
    assume (!data_stall_q || (wr_data_valid_i && wr_data_i == data_q));

    // Data steers nothing in the engine, so one free bit is enough to follow it
    assume (wr_data_i.data[WordBits-1:1] == '0);

    // Subordinate: B owed, ID 0, held until taken
    assume (!m_axi_bvalid || (aw_taken != b_count && w_count != b_count));
    assume (!m_axi_bvalid || m_axi_bid == '0);
    assume (!b_stall_q || (m_axi_bvalid && m_axi_bid == bid_q && m_axi_bresp == bresp_q));
  end

  // AW and W: valid held and payload stable until taken, and legal bursts
  assert property (@(posedge clk_i) !rst_ni || !aw_stall_q ||
                   (m_axi_awvalid && m_axi_awid == awid_q && m_axi_awaddr == awaddr_q &&
                    m_axi_awlen == awlen_q));
  assert property (@(posedge clk_i) !rst_ni || !w_stall_q ||
                   (m_axi_wvalid && m_axi_wdata == wdata_q && m_axi_wstrb == wstrb_q &&
                    m_axi_wlast == wlast_q));
  assert property (@(posedge clk_i) !rst_ni || !m_axi_awvalid ||
                   (m_axi_awid == '0 && m_axi_awlen < 8'd16 && m_axi_awsize == 3'd3 &&
                    m_axi_awburst == 2'b01 && m_axi_awaddr[2:0] == 3'b000 &&
                    {1'b0, m_axi_awaddr[11:0]} + 13'({m_axi_awlen[3:0] + 5'd1, 3'b000}) <= 13'h1000));
  assert property (@(posedge clk_i) !rst_ni || !m_axi_wvalid || m_axi_wstrb == '1);

  // No W beat without its burst's address, and exactly AWLEN + 1 beats a burst
  assert property (@(posedge clk_i) !rst_ni || !m_axi_wvalid || (w_lead != '0 && w_lead <= 4'd9));
  assert property (@(posedge clk_i) !rst_ni || !m_axi_wvalid || m_axi_wlast == (w_beat == aw_length[w_count]));

  // Client: one completion a command in command order
  assert property (@(posedge clk_i) !rst_ni || !wr_rsp_valid || (in_flight != '0 && wr_rsp.tag == done_count));
  assert property (@(posedge clk_i) !rst_ni || !rsp_stall_q || (wr_rsp_valid && wr_rsp == rsp_q));

`ifdef DMA_BOUNDS
  // The command in flight, whether it failed its window check when it was taken, and the
  // client's data beats still owed for it
  dma_cmd_t current;
  logic failed;
  logic [DmaWordsBits-1:0] data_left;
  logic [AxiAddrBits:0] current_end;
  logic [AxiAddrBits:0] accept_end;
  logic [AxiAddrBits:0] aw_end;

  assign accept_end = {1'b0, wr_cmd_i.addr} + {{(AxiAddrBits - DmaWordsBits - 2) {1'b0}}, wr_cmd_i.words, 3'b000};
  assign current_end = {1'b0, current.addr} + {{(AxiAddrBits - DmaWordsBits - 2) {1'b0}}, current.words, 3'b000};
  assign aw_end = {1'b0, m_axi_awaddr} + 41'({{1'b0, m_axi_awlen[3:0]} + 5'd1, 3'b000});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current <= '0;
      failed <= 1'b0;
      data_left <= '0;
    end else begin
      if (cmd_take) begin
        current <= wr_cmd_i;
        failed <= wr_cmd_i.words == '0 || wr_cmd_i.words > DmaWordsBits'(DmaMaxWords) ||
            wr_cmd_i.addr[2:0] != 3'b000 || wr_cmd_i.addr < windows_i[wr_cmd_i.context_id[0]].base ||
            accept_end > {1'b0, windows_i[wr_cmd_i.context_id[0]].limit};
        data_left <= wr_cmd_i.words;
      end else if (data_take) begin
        data_left <= data_left - 1'b1;
      end
    end
  end

  always_comb begin
    // One command at a time, taken once the last one has finished and sent its data
    assume (!wr_cmd_valid_i || (in_flight == '0 && data_left == '0));
    assume (!wr_data_valid_i || data_left != '0);
    assume (!wr_data_valid_i || wr_data_i.last == (data_left == 8'd1));

    // Windows only narrow
    if (!start) begin
      for (int context_id = 0; context_id < 2; context_id++) begin
        assume (windows_i[context_id].base >= windows_q[context_id].base);
        assume (windows_i[context_id].limit <= windows_q[context_id].limit);
      end
    end
  end

  // A failed command puts nothing on AW or W and completes with bounds set
  assert property (@(posedge clk_i) !rst_ni || !m_axi_awvalid || !failed);
  assert property (@(posedge clk_i) !rst_ni || !m_axi_wvalid || !failed);
  assert property (@(posedge clk_i) !rst_ni || !wr_rsp_valid || !failed || (wr_rsp.error && wr_rsp.bounds));

  // Every new burst lies inside its command and inside the window of the cycle it was split
  assert property (@(posedge clk_i) !rst_ni || !aw_new ||
                   (m_axi_awaddr >= current.addr && aw_end <= current_end &&
                    m_axi_awaddr >= windows_q[current.context_id[0]].base &&
                    aw_end <= {1'b0, windows_q[current.context_id[0]].limit}));

  cover property (@(posedge clk_i) rst_ni && rsp_take && wr_rsp.bounds && w_count != '0);
  cover property (@(posedge clk_i) rst_ni && rsp_take && failed && current.words > 8'd16 && current.words <= 8'd128);
`else
  cover property (@(posedge clk_i) rst_ni && 4'(aw_taken - b_count) == 4'd8);
  cover property (@(posedge clk_i) rst_ni && w_take && m_axi_wlast && w_beat >= 4'd3 && aw_stall_q);
  cover property (@(posedge clk_i) rst_ni && rsp_take && !wr_rsp.error && wr_rsp.tag == 4'd2);
`endif

endmodule
