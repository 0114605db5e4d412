// Read side of ipk_dma against an AXI4 subordinate and a client that follow their port rules
module ipk_dma_read_check
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input dma_window_t [1:0] windows_i,
    input logic              rd_cmd_valid_i,
    input dma_cmd_t          rd_cmd_i,
    input logic              rd_data_ready_i,

    input logic                   m_axi_arready,
    input logic                   m_axi_rvalid,
    input logic [  AxiIdBits-1:0] m_axi_rid,
    input logic [AxiDataBits-1:0] m_axi_rdata,
    input logic [            1:0] m_axi_rresp,
    input logic                   m_axi_rlast
);

  localparam int unsigned Slots = 8;
  localparam int unsigned TagCount = 1 << DmaTagBits;

  logic rd_cmd_ready;
  logic rd_data_valid;
  dma_rd_data_t rd_data;
  logic m_axi_arvalid;
  logic [AxiIdBits-1:0] m_axi_arid;
  axi_addr_t m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_rready;

  // Two contexts, the others closed
  dma_window_t [IpkCfg.num_contexts-1:0] windows;

  assign windows = {{(IpkCfg.num_contexts - 2) {dma_window_t'('0)}}, windows_i};

  ipk_dma u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .windows_i      (windows),
      .rd_cmd_valid_i (rd_cmd_valid_i),
      .rd_cmd_ready_o (rd_cmd_ready),
      .rd_cmd_i       (rd_cmd_i),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data),
      .wr_cmd_valid_i (1'b0),
      .wr_cmd_ready_o (),
      .wr_cmd_i       ('0),
      .wr_data_valid_i(1'b0),
      .wr_data_ready_o(),
      .wr_data_i      ('0),
      .wr_rsp_valid_o (),
      .wr_rsp_ready_i (1'b1),
      .wr_rsp_o       (),
      .m_axi_awvalid  (),
      .m_axi_awready  (1'b0),
      .m_axi_awid     (),
      .m_axi_awaddr   (),
      .m_axi_awlen    (),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_wvalid   (),
      .m_axi_wready   (1'b0),
      .m_axi_wdata    (),
      .m_axi_wstrb    (),
      .m_axi_wlast    (),
      .m_axi_bvalid   (1'b0),
      .m_axi_bready   (),
      .m_axi_bid      ('0),
      .m_axi_bresp    ('0),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // Handshakes
  logic cmd_take;
  logic ar_take;
  logic r_take;
  logic out_take;

  assign cmd_take = rd_cmd_valid_i && rd_cmd_ready;
  assign ar_take  = m_axi_arvalid && m_axi_arready;
  assign r_take   = m_axi_rvalid && m_axi_rready;
  assign out_take = rd_data_valid && rd_data_ready_i;

  // Subordinate model, one burst record per ID
  logic [Slots-1:0] id_busy;
  logic [3:0] id_length[Slots];
  logic [3:0] id_beat[Slots];
  logic [3:0] outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy <= '0;
      outstanding <= '0;
      for (int id = 0; id < Slots; id++) begin
        id_length[id] <= '0;
        id_beat[id]   <= '0;
      end
    end else begin
      if (ar_take) begin
        id_busy[m_axi_arid[2:0]]   <= 1'b1;
        id_length[m_axi_arid[2:0]] <= m_axi_arlen[3:0];
        id_beat[m_axi_arid[2:0]]   <= '0;
      end
      if (r_take) begin
        id_beat[m_axi_rid[2:0]] <= id_beat[m_axi_rid[2:0]] + 1'b1;
        if (m_axi_rlast) begin
          id_busy[m_axi_rid[2:0]] <= 1'b0;
        end
      end
      if (ar_take && !(r_take && m_axi_rlast)) begin
        outstanding <= outstanding + 1'b1;
      end else if (!ar_take && r_take && m_axi_rlast) begin
        outstanding <= outstanding - 1'b1;
      end
    end
  end

  // Client model. Tags count the accepted commands, so the expected tag of the next
  // response is the count of finished commands.
  logic [DmaTagBits-1:0] cmd_count;
  logic [DmaTagBits-1:0] done_count;
  logic [4:0] in_flight;
  logic [DmaWordsBits-1:0] cmd_words[TagCount];
  logic [DmaWordsBits-1:0] out_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_count  <= '0;
      done_count <= '0;
      in_flight  <= '0;
      out_beat   <= '0;
      for (int tag = 0; tag < TagCount; tag++) begin
        cmd_words[tag] <= '0;
      end
    end else begin
      if (cmd_take) begin
        cmd_count <= cmd_count + 1'b1;
        cmd_words[cmd_count] <= rd_cmd_i.words;
      end
      if (out_take) begin
        out_beat <= rd_data.last ? '0 : out_beat + 1'b1;
        if (rd_data.last) begin
          done_count <= done_count + 1'b1;
        end
      end
      if (cmd_take && !(out_take && rd_data.last)) begin
        in_flight <= in_flight + 1'b1;
      end else if (!cmd_take && out_take && rd_data.last) begin
        in_flight <= in_flight - 1'b1;
      end
    end
  end

  // Last cycle's stalls, for the stability rules
  logic ar_stall_q;
  logic [AxiIdBits-1:0] arid_q;
  axi_addr_t araddr_q;
  logic [7:0] arlen_q;
  logic r_stall_q;
  logic [AxiIdBits-1:0] rid_q;
  logic [AxiDataBits-1:0] rdata_q;
  logic [1:0] rresp_q;
  logic rlast_q;
  logic cmd_stall_q;
  dma_cmd_t cmd_q;
  logic out_stall_q;
  dma_rd_data_t out_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_stall_q  <= 1'b0;
      r_stall_q   <= 1'b0;
      cmd_stall_q <= 1'b0;
      out_stall_q <= 1'b0;
    end else begin
      ar_stall_q  <= m_axi_arvalid && !m_axi_arready;
      r_stall_q   <= m_axi_rvalid && !m_axi_rready;
      cmd_stall_q <= rd_cmd_valid_i && !rd_cmd_ready;
      out_stall_q <= rd_data_valid && !rd_data_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    arid_q <= m_axi_arid;
    araddr_q <= m_axi_araddr;
    arlen_q <= m_axi_arlen;
    rid_q <= m_axi_rid;
    rdata_q <= m_axi_rdata;
    rresp_q <= m_axi_rresp;
    rlast_q <= m_axi_rlast;
    cmd_q <= rd_cmd_i;
    out_q <= rd_data;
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

    // Client: commands held until taken, tags in order, two contexts
    assume (!cmd_stall_q || (rd_cmd_valid_i && rd_cmd_i == cmd_q));
    assume (!rd_cmd_valid_i || rd_cmd_i.tag == cmd_count);
    assume (!rd_cmd_valid_i || rd_cmd_i.context_id < 2);
    assume (!rd_cmd_valid_i || in_flight < 5'd15);

    // Subordinate: R only for an ID with a burst, RLAST on its last beat, held until taken.
    // Data steers nothing in the engine, so one free bit is enough to follow it.
    assume (!m_axi_rvalid || (m_axi_rid < AxiIdBits'(Slots) && id_busy[m_axi_rid[2:0]]));
    assume (!m_axi_rvalid || m_axi_rlast == (id_beat[m_axi_rid[2:0]] == id_length[m_axi_rid[2:0]]));
    assume (m_axi_rdata[AxiDataBits-1:1] == '0);
    assume (!r_stall_q || (m_axi_rvalid && m_axi_rid == rid_q && m_axi_rdata == rdata_q &&
                           m_axi_rresp == rresp_q && m_axi_rlast == rlast_q));
  end

  // AR: valid held and payload stable until taken, and a legal burst
  assert property (@(posedge clk_i) !rst_ni || !ar_stall_q ||
                   (m_axi_arvalid && m_axi_arid == arid_q && m_axi_araddr == araddr_q &&
                    m_axi_arlen == arlen_q));
  assert property (@(posedge clk_i) !rst_ni || !m_axi_arvalid ||
                   (m_axi_arlen < 8'd16 && m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01 &&
                    m_axi_araddr[2:0] == 3'b000 &&
                    {1'b0, m_axi_araddr[11:0]} + {1'b0, m_axi_arlen[3:0] + 5'd1, 3'b000} <= 13'h1000));

  // At most eight reads outstanding, and never two on one ID, so R keeps the AR order per ID
  assert property (@(posedge clk_i) !rst_ni || outstanding + {3'b000, m_axi_arvalid} <= 4'd8);
  assert property (@(posedge clk_i) !rst_ni || !m_axi_arvalid ||
                   (m_axi_arid < AxiIdBits'(Slots) && !id_busy[m_axi_arid[2:0]]));

  // Every R beat is taken
  assert property (@(posedge clk_i) !rst_ni || !m_axi_rvalid || m_axi_rready);

  // Induction helpers: the subordinate's view of each ID matches the engine's slot
  for (genvar slot = 0; slot < Slots; slot++) begin : g_slot
    logic in_use;
    logic pending;

    assign in_use  = {1'b0, 3'(slot - u_dma.u_rd.head_ptr)} < u_dma.u_rd.used;
    assign pending = m_axi_arvalid && m_axi_arid == AxiIdBits'(slot);

    assert property (@(posedge clk_i) !rst_ni || id_busy[slot] == (in_use && !u_dma.u_rd.slot_info[slot].bounds &&
                     u_dma.u_rd.received[slot] < u_dma.u_rd.slot_info[slot].beats && !pending));
    assert property (@(posedge clk_i) !rst_ni || !in_use || u_dma.u_rd.slot_info[slot].bounds ||
                     (u_dma.u_rd.slot_info[slot].beats != '0 && u_dma.u_rd.slot_info[slot].beats <= 5'd16));
    assert property (@(posedge clk_i) !rst_ni || !id_busy[slot] ||
                     ({1'b0, id_length[slot]} == u_dma.u_rd.slot_info[slot].beats - 1'b1 &&
                      {1'b0, id_beat[slot]} == u_dma.u_rd.received[slot]));
    assert property (@(posedge clk_i) !rst_ni || !pending ||
                     (in_use && !u_dma.u_rd.slot_info[slot].bounds && u_dma.u_rd.received[slot] == '0 &&
                      {1'b0, m_axi_arlen[3:0]} == u_dma.u_rd.slot_info[slot].beats - 1'b1));
  end

  assert property (@(posedge clk_i) !rst_ni || !u_dma.u_rd_split.split_valid || u_dma.u_rd_split.split_bounds ||
                   (u_dma.u_rd_split.split_addr[2:0] == 3'b000 && u_dma.u_rd_split.split_remaining != '0 &&
                    u_dma.u_rd_split.split_end == {1'b0, u_dma.u_rd_split.split_addr} +
                    {{(AxiAddrBits - DmaWordsBits - 2) {1'b0}}, u_dma.u_rd_split.split_remaining, 3'b000}));
  assert property (@(posedge clk_i) !rst_ni || u_dma.u_rd.used <= 4'd8);
  assert property (@(posedge clk_i) !rst_ni || u_dma.u_rd.alloc_ptr == 3'(u_dma.u_rd.head_ptr + u_dma.u_rd.used));
  assert property (@(posedge clk_i) !rst_ni || outstanding == 4'($countones(id_busy)));
  assert property (@(posedge clk_i) !rst_ni || !m_axi_arvalid || m_axi_arlen[7:4] == '0);

`ifdef DMA_CLIENT
  // Client: one response a command in command order, with exactly words beats when good
  assert property (@(posedge clk_i) !rst_ni || !rd_data_valid ||
                   (in_flight != '0 && rd_data.tag == done_count));
  assert property (@(posedge clk_i) !rst_ni || !rd_data_valid || rd_data.bounds ||
                   out_beat < cmd_words[done_count]);
  assert property (@(posedge clk_i) !rst_ni || !rd_data_valid || rd_data.bounds || !rd_data.last ||
                   out_beat + 1'b1 == cmd_words[done_count]);
  assert property (@(posedge clk_i) !rst_ni || !rd_data_valid || !rd_data.bounds ||
                   (rd_data.last && rd_data.error));
  assert property (@(posedge clk_i) !rst_ni || !out_stall_q || (rd_data_valid && rd_data == out_q));

`endif

  // Reach checks
  cover property (@(posedge clk_i) rst_ni && outstanding == 4'd8);
  cover property (@(posedge clk_i) rst_ni && out_take && rd_data.last && !rd_data.bounds &&
                  cmd_words[done_count] >= 8'd4);
  cover property (@(posedge clk_i) rst_ni && out_take && rd_data.bounds && out_beat != '0);

endmodule
