// AXI4-Lite subordinate rules of ipk_host_axil against a manager that follows its own
module ipk_host_axil_check
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                              awvalid_i,
    input logic          [  RegAddrBits-1:0] awaddr_i,
    input logic                              wvalid_i,
    input logic          [  RegDataBits-1:0] wdata_i,
    input logic          [RegDataBits/8-1:0] wstrb_i,
    input logic                              bready_i,
    input logic                              arvalid_i,
    input logic          [  RegAddrBits-1:0] araddr_i,
    input logic                              rready_i,
    input host_reg_rsp_t                     reg_rsp_i
);

  logic awready;
  logic wready;
  logic bvalid;
  logic [1:0] bresp;
  logic arready;
  logic rvalid;
  logic [RegDataBits-1:0] rdata;
  logic [1:0] rresp;
  logic reg_valid;
  host_reg_req_t reg_req;

  ipk_host_axil u_axil (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .awvalid_i  (awvalid_i),
      .awready_o  (awready),
      .awaddr_i   (awaddr_i),
      .wvalid_i   (wvalid_i),
      .wready_o   (wready),
      .wdata_i    (wdata_i),
      .wstrb_i    (wstrb_i),
      .bvalid_o   (bvalid),
      .bready_i   (bready_i),
      .bresp_o    (bresp),
      .arvalid_i  (arvalid_i),
      .arready_o  (arready),
      .araddr_i   (araddr_i),
      .rvalid_o   (rvalid),
      .rready_i   (rready_i),
      .rdata_o    (rdata),
      .rresp_o    (rresp),
      .reg_valid_o(reg_valid),
      .reg_req_o  (reg_req),
      .reg_rsp_i  (reg_rsp_i)
  );

  // Handshakes
  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;

  assign aw_take = awvalid_i && awready;
  assign w_take  = wvalid_i && wready;
  assign b_take  = bvalid && bready_i;
  assign ar_take = arvalid_i && arready;
  assign r_take  = rvalid && rready_i;

  // Requests taken and answered, and the payload each answer must carry
  logic [2:0] aw_count;
  logic [2:0] w_count;
  logic [2:0] b_count;
  logic [2:0] ar_count;
  logic [2:0] r_count;
  logic [RegAddrBits-1:0] aw_addr;
  logic [RegDataBits-1:0] w_data;
  logic [RegDataBits/8-1:0] w_strb;
  logic [RegAddrBits-1:0] ar_addr;
  logic [1:0] b_expected;
  logic [1:0] r_expected;
  logic [RegDataBits-1:0] rdata_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
    end else begin
      aw_count <= aw_count + 3'(aw_take);
      w_count  <= w_count + 3'(w_take);
      b_count  <= b_count + 3'(b_take);
      ar_count <= ar_count + 3'(ar_take);
      r_count  <= r_count + 3'(r_take);
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_addr <= awaddr_i;
    end
    if (w_take) begin
      w_data <= wdata_i;
      w_strb <= wstrb_i;
    end
    if (ar_take) begin
      ar_addr <= araddr_i;
    end
    if (reg_valid && reg_req.write) begin
      b_expected <= reg_rsp_i.error ? 2'b10 : 2'b00;
    end
    if (reg_valid && !reg_req.write) begin
      r_expected <= reg_rsp_i.error ? 2'b10 : 2'b00;
      rdata_expected <= reg_rsp_i.data;
    end
  end

  // Last cycle's stalls, for the stability rules
  logic aw_stall_q;
  logic w_stall_q;
  logic ar_stall_q;
  logic b_stall_q;
  logic r_stall_q;
  logic [RegAddrBits-1:0] awaddr_q;
  logic [RegDataBits-1:0] wdata_q;
  logic [RegDataBits/8-1:0] wstrb_q;
  logic [RegAddrBits-1:0] araddr_q;
  logic [1:0] bresp_q;
  logic [1:0] rresp_q;
  logic [RegDataBits-1:0] rdata_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
      ar_stall_q <= 1'b0;
      b_stall_q  <= 1'b0;
      r_stall_q  <= 1'b0;
    end else begin
      aw_stall_q <= awvalid_i && !awready;
      w_stall_q  <= wvalid_i && !wready;
      ar_stall_q <= arvalid_i && !arready;
      b_stall_q  <= bvalid && !bready_i;
      r_stall_q  <= rvalid && !rready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    awaddr_q <= awaddr_i;
    wdata_q  <= wdata_i;
    wstrb_q  <= wstrb_i;
    araddr_q <= araddr_i;
    bresp_q  <= bresp;
    rresp_q  <= rresp;
    rdata_q  <= rdata;
  end

  // Start in reset
  logic start = 1'b1;

  always_ff @(posedge clk_i) begin
    start <= 1'b0;
  end

  // Manager: every request held and stable until taken
  always_comb begin
    if (start) begin
      assume (!rst_ni);
    end
    assume (!aw_stall_q || (awvalid_i && awaddr_i == awaddr_q));
    assume (!w_stall_q || (wvalid_i && wdata_i == wdata_q && wstrb_i == wstrb_q));
    assume (!ar_stall_q || (arvalid_i && araddr_i == araddr_q));
  end

  // Nothing is taken in reset
  assert property (@(posedge clk_i) rst_ni || (!awready && !wready && !arready && !bvalid && !rvalid));

  // B and R: valid held and payload stable until taken
  assert property (@(posedge clk_i) !rst_ni || !b_stall_q || (bvalid && bresp == bresp_q));
  assert property (@(posedge clk_i) !rst_ni || !r_stall_q || (rvalid && rresp == rresp_q && rdata == rdata_q));

  // One register access and one response a request, with the request's own payload
  assert property (@(posedge clk_i) !rst_ni || (3'(aw_count - b_count) <= 3'd2 && 3'(w_count - b_count) <= 3'd2 &&
                                                3'(ar_count - r_count) <= 3'd2));
  assert property (@(posedge clk_i) !rst_ni || !bvalid || (aw_count != b_count && w_count != b_count));
  assert property (@(posedge clk_i) !rst_ni || !rvalid || ar_count != r_count);
  assert property (@(posedge clk_i) !rst_ni || !(reg_valid && reg_req.write) ||
                   (3'(aw_count - b_count - 3'(bvalid)) == 3'd1 && 3'(w_count - b_count - 3'(bvalid)) == 3'd1 &&
                    reg_req.addr == aw_addr && reg_req.data == w_data && reg_req.strb == w_strb));
  assert property (@(posedge clk_i) !rst_ni || !(reg_valid && !reg_req.write) ||
                   (3'(ar_count - r_count - 3'(rvalid)) == 3'd1 && reg_req.addr == ar_addr));
  assert property (@(posedge clk_i) !rst_ni || !bvalid || bresp == b_expected);
  assert property (@(posedge clk_i) !rst_ni || !rvalid || (rresp == r_expected && rdata == rdata_expected));

  cover property (@(posedge clk_i) rst_ni && b_take && r_take && bresp == 2'b10);
  cover property (@(posedge clk_i) rst_ni && 3'(aw_count - b_count) == 3'd2 && 3'(ar_count - r_count) == 3'd2);

endmodule
