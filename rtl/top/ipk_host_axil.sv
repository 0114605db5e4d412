// AXI4-Lite subordinate front end.
// AW, W and AR are each held in a one-entry register, so AW and W may arrive in either
// order. A held write with both halves, or a held read, becomes one register access when
// its response register is free; reads and writes alternate when both are waiting.
module ipk_host_axil
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type reg_req_t = host_reg_req_t,
    parameter type reg_rsp_t = host_reg_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              awvalid_i,
    output logic                              awready_o,
    input  logic     [Cfg.reg_addr_width-1:0] awaddr_i,
    input  logic                              wvalid_i,
    output logic                              wready_o,
    input  logic     [       RegDataBits-1:0] wdata_i,
    input  logic     [     RegDataBits/8-1:0] wstrb_i,
    output logic                              bvalid_o,
    input  logic                              bready_i,
    output logic     [                   1:0] bresp_o,
    input  logic                              arvalid_i,
    output logic                              arready_o,
    input  logic     [Cfg.reg_addr_width-1:0] araddr_i,
    output logic                              rvalid_o,
    input  logic                              rready_i,
    output logic     [       RegDataBits-1:0] rdata_o,
    output logic     [                   1:0] rresp_o,
    output logic                              reg_valid_o,
    output reg_req_t                          reg_req_o,
    input  reg_rsp_t                          reg_rsp_i
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlverr = 2'b10;

  // Request holding registers
  logic aw_held_q;
  logic w_held_q;
  logic ar_held_q;
  logic [Cfg.reg_addr_width-1:0] aw_addr_q;
  logic [Cfg.reg_addr_width-1:0] ar_addr_q;
  logic [RegDataBits-1:0] w_data_q;
  logic [RegDataBits/8-1:0] w_strb_q;

  logic write_take;
  logic read_take;
  logic write_ready;
  logic read_ready;
  logic last_was_read_q;

  // Ready is gated with the reset itself, so nothing is taken in reset and an access is
  // taken in the first cycle after release
  assign awready_o = rst_ni && !aw_held_q;
  assign wready_o = rst_ni && !w_held_q;
  assign arready_o = rst_ni && !ar_held_q;

  assign write_ready = aw_held_q && w_held_q && !bvalid_o;
  assign read_ready = ar_held_q && !rvalid_o;
  assign write_take = write_ready && (!read_ready || last_was_read_q);
  assign read_take = read_ready && !write_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held_q <= 1'b0;
      w_held_q <= 1'b0;
      ar_held_q <= 1'b0;
      last_was_read_q <= 1'b0;
    end else begin
      if (awvalid_i && awready_o) begin
        aw_held_q <= 1'b1;
      end else if (write_take) begin
        aw_held_q <= 1'b0;
      end
      if (wvalid_i && wready_o) begin
        w_held_q <= 1'b1;
      end else if (write_take) begin
        w_held_q <= 1'b0;
      end
      if (arvalid_i && arready_o) begin
        ar_held_q <= 1'b1;
      end else if (read_take) begin
        ar_held_q <= 1'b0;
      end
      if (write_take || read_take) begin
        last_was_read_q <= read_take;
      end
    end
  end

  // Payload registers carry no control
  always_ff @(posedge clk_i) begin
    if (awvalid_i && awready_o) begin
      aw_addr_q <= awaddr_i;
    end
    if (wvalid_i && wready_o) begin
      w_data_q <= wdata_i;
      w_strb_q <= wstrb_i;
    end
    if (arvalid_i && arready_o) begin
      ar_addr_q <= araddr_i;
    end
  end

  // Register access
  always_comb begin
    reg_req_o = '0;
    reg_req_o.write = write_take;
    reg_req_o.addr = write_take ? aw_addr_q : ar_addr_q;
    reg_req_o.data = w_data_q;
    reg_req_o.strb = w_strb_q;
  end

  assign reg_valid_o = write_take || read_take;

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_o <= 1'b0;
      bresp_o  <= RespOkay;
      rvalid_o <= 1'b0;
      rresp_o  <= RespOkay;
      rdata_o  <= '0;
    end else begin
      if (write_take) begin
        bvalid_o <= 1'b1;
        bresp_o  <= reg_rsp_i.error ? RespSlverr : RespOkay;
      end else if (bready_i) begin
        bvalid_o <= 1'b0;
      end
      if (read_take) begin
        rvalid_o <= 1'b1;
        rresp_o  <= reg_rsp_i.error ? RespSlverr : RespOkay;
        rdata_o  <= reg_rsp_i.data;
      end else if (rready_i) begin
        rvalid_o <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_o && !bready_i |=> bvalid_o && $stable(
      bresp_o
  ))
  else $error("write response dropped under back-pressure");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_o && !rready_i |=> rvalid_o && $stable(
      {rresp_o, rdata_o}
  ))
  else $error("read response dropped under back-pressure");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(write_take && read_take))
  else $error("read and write in one cycle");

  // Manager side, held and stable until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_o |=> awvalid_i && $stable(
      awaddr_i
  ))
  else $error("AW changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_o |=> wvalid_i && $stable(
      {wdata_i, wstrb_i}
  ))
  else $error("W changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) arvalid_i && !arready_o |=> arvalid_i && $stable(
      araddr_i
  ))
  else $error("AR changed before it was taken");

  // One register access and one response a request
  logic [2:0] aw_count;
  logic [2:0] w_count;
  logic [2:0] b_count;
  logic [2:0] ar_count;
  logic [2:0] r_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count <= '0;
      w_count  <= '0;
      b_count  <= '0;
      ar_count <= '0;
      r_count  <= '0;
    end else begin
      aw_count <= aw_count + 3'(awvalid_i && awready_o);
      w_count  <= w_count + 3'(wvalid_i && wready_o);
      b_count  <= b_count + 3'(bvalid_o && bready_i);
      ar_count <= ar_count + 3'(arvalid_i && arready_o);
      r_count  <= r_count + 3'(rvalid_o && rready_i);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   3'(aw_count - b_count) <= 3'd2 && 3'(w_count - b_count) <= 3'd2 && 3'(ar_count - r_count) <= 3'd2)
  else $error("more requests taken than the holding registers keep");
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_o |-> aw_count != b_count && w_count != b_count)
  else $error("write response without its request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_o |-> ar_count != r_count)
  else $error("read response without its request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_take |->
                   3'(aw_count - b_count) == 3'd1 && 3'(w_count - b_count) == 3'd1)
  else $error("register write without exactly one AW and one W");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_take |-> 3'(ar_count - r_count) == 3'd1)
  else $error("register read without exactly one AR");
`endif

endmodule
