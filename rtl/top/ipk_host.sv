// Register block behind the AXI4-Lite port.
// Software-written ring, context and global registers live here and feed the scheduler,
// the bus manager and the key store. Every access is one whole register: a write with a
// partial strobe, a write to a read-only or unmapped address and a read of an unmapped
// address are answered OKAY and change nothing.
module ipk_host
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type reg_req_t = host_reg_req_t,
    parameter type reg_rsp_t = host_reg_rsp_t,
    parameter type ring_cfg_t = ipk_pkg::ring_cfg_t,
    parameter type ring_state_t = ipk_pkg::ring_state_t,
    parameter type err_capture_t = ipk_pkg::err_capture_t,
    parameter type window_t = dma_window_t,
    parameter type key_zeroize_t = ipk_pkg::key_zeroize_t,
    parameter type key_meta_t = ipk_pkg::key_meta_t
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // Register port
    input  logic                                  s_axil_awvalid,
    output logic                                  s_axil_awready,
    input  logic         [Cfg.reg_addr_width-1:0] s_axil_awaddr,
    input  logic         [                   2:0] s_axil_awprot,
    input  logic                                  s_axil_wvalid,
    output logic                                  s_axil_wready,
    input  logic         [       RegDataBits-1:0] s_axil_wdata,
    input  logic         [     RegDataBits/8-1:0] s_axil_wstrb,
    output logic                                  s_axil_bvalid,
    input  logic                                  s_axil_bready,
    output logic         [                   1:0] s_axil_bresp,
    input  logic                                  s_axil_arvalid,
    output logic                                  s_axil_arready,
    input  logic         [Cfg.reg_addr_width-1:0] s_axil_araddr,
    input  logic         [                   2:0] s_axil_arprot,
    output logic                                  s_axil_rvalid,
    input  logic                                  s_axil_rready,
    output logic         [       RegDataBits-1:0] s_axil_rdata,
    output logic         [                   1:0] s_axil_rresp,
    // Scheduler
    output logic                                  fetch_enable_o,
    output ring_cfg_t    [     Cfg.num_rings-1:0] ring_cfg_o,
    output logic         [     Cfg.num_rings-1:0] ring_abort_o,
    output logic         [     Cfg.num_rings-1:0] ring_reset_o,
    input  ring_state_t  [     Cfg.num_rings-1:0] ring_state_i,
    input  logic         [     Cfg.num_rings-1:0] ring_irq_i,
    input  logic         [     Cfg.num_rings-1:0] ring_reset_done_i,
    input  logic                                  err_valid_i,
    input  err_capture_t                          err_i,
    input  logic                                  sched_idle_i,
    input  logic                                  write_pending_i,
    input  logic         [     Cfg.num_cores-1:0] core_busy_i,
    // Bus manager windows
    output window_t      [  Cfg.num_contexts-1:0] windows_o,
    // Key store
    output logic                                  key_zeroize_valid_o,
    output key_zeroize_t                          key_zeroize_o,
    input  key_meta_t    [ Cfg.num_key_slots-1:0] key_meta_i,
    input  logic                                  key_sweep_i,
    // Entropy
    input  logic                                  ent_fail_i,
    output logic                                  irq_o
);

  localparam int unsigned NumRings = Cfg.num_rings;
  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned AddrBits = Cfg.reg_addr_width;

  localparam logic [RegDataBits-1:0] IdValue = 32'h4950_4b41;
  localparam logic [RegDataBits-1:0] VersionValue = 32'h0001_0000;
  localparam logic [RingSizeBits-1:0] MinSize = 4'd2;
  localparam logic [RingSizeBits-1:0] MaxSize = 4'd12;

  // Global register offsets
  localparam logic [7:0] OffsetId = 8'h00;
  localparam logic [7:0] OffsetVersion = 8'h04;
  localparam logic [7:0] OffsetHwcfg = 8'h08;
  localparam logic [7:0] OffsetCtrl = 8'h10;
  localparam logic [7:0] OffsetStatus = 8'h14;
  localparam logic [7:0] OffsetIrqStatus = 8'h18;
  localparam logic [7:0] OffsetIrqEnable = 8'h1c;
  localparam logic [7:0] OffsetErrInfo = 8'h20;
  localparam logic [7:0] OffsetErrAddrLo = 8'h24;
  localparam logic [7:0] OffsetErrAddrHi = 8'h28;
  localparam logic [7:0] OffsetKeyCmd = 8'h30;

  // Ring register word offsets
  localparam logic [3:0] RingBaseLo = 4'h0;
  localparam logic [3:0] RingBaseHi = 4'h1;
  localparam logic [3:0] RingCqBaseLo = 4'h2;
  localparam logic [3:0] RingCqBaseHi = 4'h3;
  localparam logic [3:0] RingCfg = 4'h4;
  localparam logic [3:0] RingCtrl = 4'h5;
  localparam logic [3:0] RingState = 4'h6;
  localparam logic [3:0] RingTail = 4'h7;
  localparam logic [3:0] RingHead = 4'h8;
  localparam logic [3:0] RingCqHead = 4'h9;
  localparam logic [3:0] RingCqTail = 4'ha;

  // Key commands
  localparam logic [1:0] KeyCmdSlot = 2'd1;
  localparam logic [1:0] KeyCmdAll = 2'd2;

  // Front end
  logic reg_valid;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  logic axil_bvalid;
  logic axil_bready;

  ipk_host_axil #(
      .Cfg      (Cfg),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_axil (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .awvalid_i  (s_axil_awvalid),
      .awready_o  (s_axil_awready),
      .awaddr_i   (s_axil_awaddr),
      .wvalid_i   (s_axil_wvalid),
      .wready_o   (s_axil_wready),
      .wdata_i    (s_axil_wdata),
      .wstrb_i    (s_axil_wstrb),
      .bvalid_o   (axil_bvalid),
      .bready_i   (axil_bready),
      .bresp_o    (s_axil_bresp),
      .arvalid_i  (s_axil_arvalid),
      .arready_o  (s_axil_arready),
      .araddr_i   (s_axil_araddr),
      .rvalid_o   (s_axil_rvalid),
      .rready_i   (s_axil_rready),
      .rdata_o    (s_axil_rdata),
      .rresp_o    (s_axil_rresp),
      .reg_valid_o(reg_valid),
      .reg_req_o  (reg_req),
      .reg_rsp_i  (reg_rsp)
  );

  // Address decode
  logic [AddrBits-1:0] addr;
  logic area_global;
  logic area_key;
  logic area_ring;
  logic area_context;
  logic [7:0] global_offset;
  ring_id_t ring_sel;
  logic [3:0] ring_offset;
  context_id_t context_sel;
  logic [1:0] context_offset;
  key_slot_t key_sel;
  logic write;
  logic [RegDataBits-1:0] wdata;

  assign addr = {reg_req.addr[AddrBits-1:2], 2'b00};
  assign area_global = addr[15:8] == 8'h00;
  assign area_key = addr[15:7] == 9'h002;
  assign area_ring = addr[15:10] == 6'h04 && 32'(ring_sel) < NumRings;
  assign area_context = addr[15:8] == 8'h20;
  assign global_offset = addr[7:0];
  assign ring_sel = addr[9:6];
  assign ring_offset = addr[5:2];
  assign context_sel = addr[7:4];
  assign context_offset = addr[3:2];
  assign key_sel = addr[6:2];
  assign write = reg_valid && reg_req.write && reg_req.strb == '1;
  assign wdata = reg_req.data;

  // Global registers
  logic ctrl_enable_q;
  logic [NumRings-1:0] irq_status_q;
  logic [NumRings-1:0] irq_enable_q;
  logic err_valid_q;
  err_capture_t err_q;

  logic write_ctrl;
  logic write_irq_status;
  logic write_irq_enable;
  logic write_err_info;
  logic write_key_cmd;

  assign write_ctrl = write && area_global && global_offset == OffsetCtrl;
  assign write_irq_status = write && area_global && global_offset == OffsetIrqStatus;
  assign write_irq_enable = write && area_global && global_offset == OffsetIrqEnable;
  assign write_err_info = write && area_global && global_offset == OffsetErrInfo;
  assign write_key_cmd = write && area_global && global_offset == OffsetKeyCmd;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_enable_q <= 1'b0;
      irq_enable_q  <= '0;
    end else begin
      if (write_ctrl) begin
        ctrl_enable_q <= wdata[0];
      end
      if (write_irq_enable) begin
        irq_enable_q <= wdata[NumRings-1:0];
      end
    end
  end

  // Interrupt status, a new completion wins over a clear
  logic [NumRings-1:0] irq_clear;

  always_comb begin
    irq_clear = ring_reset_done_i;
    if (write_irq_status) begin
      irq_clear = irq_clear | wdata[NumRings-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_o <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | ring_irq_i;
      irq_o <= |(irq_status_q & irq_enable_q);
    end
  end

  // Error capture, held until software writes 1 to VALID
  logic err_rearm;

  assign err_rearm = write_err_info && wdata[31];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else if (err_valid_i && (!err_valid_q || err_rearm)) begin
      err_valid_q <= 1'b1;
      err_q <= err_i;
    end else if (err_rearm) begin
      err_valid_q <= 1'b0;
      err_q <= '0;
    end
  end

  // Key commands leave in the cycle of the write, so the key store clears the metadata at
  // the edge that performs it. The request comes from the front end's holding registers.
  always_comb begin
    key_zeroize_valid_o = write_key_cmd && (wdata[1:0] == KeyCmdSlot || wdata[1:0] == KeyCmdAll);
    key_zeroize_o = '0;
    key_zeroize_o.all = wdata[1:0] == KeyCmdAll;
    key_zeroize_o.slot = wdata[12:8];
  end

  // Ring registers
  axi_addr_t [NumRings-1:0] ring_base_q;
  axi_addr_t [NumRings-1:0] cq_base_q;
  logic [NumRings-1:0][RingSizeBits-1:0] size_q;
  context_id_t [NumRings-1:0] context_q;
  logic [NumRings-1:0][RingPriorityBits-1:0] priority_q;
  logic [NumRings-1:0][RingWeightBits-1:0] weight_q;
  logic [NumRings-1:0] enable_q;
  ring_index_t [NumRings-1:0] tail_q;
  ring_index_t [NumRings-1:0] cq_head_q;

  function automatic ring_index_t index_mask(logic [RingSizeBits-1:0] size);
    return ring_index_t'((1 << size) - 1);
  endfunction

  function automatic logic [RingSizeBits-1:0] clamp_size(logic [RingSizeBits-1:0] size);
    if (size < MinSize) begin
      return MinSize;
    end
    if (size > MaxSize) begin
      return MaxSize;
    end
    return size;
  endfunction

  logic [NumRings-1:0] ring_write;
  logic [NumRings-1:0] ring_config_open;

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_write[ring] = write && area_ring && ring_sel == ring_id_t'(ring) &&
          !ring_state_i[ring].resetting;
      ring_config_open[ring] = !enable_q[ring] && !ring_state_i[ring].busy;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      cq_base_q <= '0;
      size_q <= '{default: MinSize};
      context_q <= '0;
      priority_q <= '0;
      weight_q <= '{default: RingWeightBits'(1)};
      enable_q <= '0;
      tail_q <= '0;
      cq_head_q <= '0;
      ring_abort_o <= '0;
      ring_reset_o <= '0;
    end else begin
      ring_abort_o <= '0;
      ring_reset_o <= '0;
      for (int ring = 0; ring < NumRings; ring++) begin
        if (ring_reset_done_i[ring]) begin
          enable_q[ring] <= 1'b0;
          tail_q[ring] <= '0;
          cq_head_q[ring] <= '0;
        end else if (ring_write[ring]) begin
          unique case (ring_offset)
            RingBaseLo: begin
              if (ring_config_open[ring]) begin
                ring_base_q[ring][31:6] <= wdata[31:6];
              end
            end
            RingBaseHi: begin
              if (ring_config_open[ring]) begin
                ring_base_q[ring][AxiAddrBits-1:32] <= wdata[AxiAddrBits-33:0];
              end
            end
            RingCqBaseLo: begin
              if (ring_config_open[ring]) begin
                cq_base_q[ring][31:4] <= wdata[31:4];
              end
            end
            RingCqBaseHi: begin
              if (ring_config_open[ring]) begin
                cq_base_q[ring][AxiAddrBits-1:32] <= wdata[AxiAddrBits-33:0];
              end
            end
            RingCfg: begin
              if (ring_config_open[ring]) begin
                size_q[ring] <= clamp_size(wdata[3:0]);
                context_q[ring] <= wdata[11:8];
                priority_q[ring] <= wdata[17:16];
                weight_q[ring] <= (wdata[27:24] == '0) ? RingWeightBits'(1) : wdata[27:24];
                // A smaller ring takes its software pointers modulo the new size, or the
                // scheduler would never see the tail or the queue head again
                tail_q[ring] <= tail_q[ring] & index_mask(clamp_size(wdata[3:0]));
                cq_head_q[ring] <= cq_head_q[ring] & index_mask(clamp_size(wdata[3:0]));
              end
            end
            RingCtrl: begin
              if (!ring_state_i[ring].aborting) begin
                // The strongest bit wins, and ABORT is ignored on a ring stopped on an error
                if (wdata[2]) begin
                  enable_q[ring] <= 1'b0;
                  ring_reset_o[ring] <= 1'b1;
                end else if (wdata[1] && !ring_state_i[ring].error) begin
                  enable_q[ring] <= 1'b0;
                  ring_abort_o[ring] <= 1'b1;
                end else begin
                  enable_q[ring] <= wdata[0];
                end
              end
            end
            RingTail: begin
              tail_q[ring] <= wdata[RingIndexBits-1:0] & index_mask(size_q[ring]);
            end
            RingCqHead: begin
              cq_head_q[ring] <= wdata[RingIndexBits-1:0] & index_mask(size_q[ring]);
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_cfg_o[ring] = '0;
      ring_cfg_o[ring].ring_base = ring_base_q[ring];
      ring_cfg_o[ring].cq_base = cq_base_q[ring];
      ring_cfg_o[ring].size = size_q[ring];
      ring_cfg_o[ring].context_id = context_q[ring];
      ring_cfg_o[ring].ring_priority = priority_q[ring];
      ring_cfg_o[ring].weight = weight_q[ring];
      ring_cfg_o[ring].enable = enable_q[ring];
      ring_cfg_o[ring].tail = tail_q[ring];
      ring_cfg_o[ring].cq_head = cq_head_q[ring];
    end
  end

  assign fetch_enable_o = ctrl_enable_q;

  // The response of a RING_CTRL write with RESET set waits for a cycle in which the scheduler,
  // which sees the reset from the next cycle on, has no result or completion record write
  // pending. A write that the completion writer has already started then has its addresses on
  // the bus, and no write of the ring starts after the response.
  logic reset_write;
  logic response_hold_q;

  assign reset_write = write && area_ring && ring_offset == RingCtrl && wdata[2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_hold_q <= 1'b0;
    end else if (reset_write) begin
      response_hold_q <= 1'b1;
    end else if (!write_pending_i) begin
      response_hold_q <= 1'b0;
    end
  end

  assign s_axil_bvalid = axil_bvalid && !response_hold_q;
  assign axil_bready   = s_axil_bready && !response_hold_q;

  // Context windows
  axi_addr_t [NumContexts-1:0] window_base_q;
  axi_addr_t [NumContexts-1:0] window_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_base_q  <= '0;
      window_limit_q <= '0;
    end else if (write && area_context) begin
      unique case (context_offset)
        2'd0: window_base_q[context_sel][31:6] <= wdata[31:6];
        2'd1: window_base_q[context_sel][AxiAddrBits-1:32] <= wdata[AxiAddrBits-33:0];
        2'd2: window_limit_q[context_sel][31:6] <= wdata[31:6];
        default: window_limit_q[context_sel][AxiAddrBits-1:32] <= wdata[AxiAddrBits-33:0];
      endcase
    end
  end

  always_comb begin
    for (int context_id = 0; context_id < NumContexts; context_id++) begin
      windows_o[context_id] = '0;
      windows_o[context_id].base = window_base_q[context_id];
      windows_o[context_id].limit = window_limit_q[context_id];
    end
  end

  // Read data
  logic [RegDataBits-1:0] global_rdata;
  logic [RegDataBits-1:0] ring_rdata;
  logic [RegDataBits-1:0] context_rdata;
  logic [RegDataBits-1:0] key_rdata;
  ring_state_t state_sel;
  logic active_sel;

  always_comb begin
    global_rdata = '0;
    unique case (global_offset)
      OffsetId: global_rdata = IdValue;
      OffsetVersion: global_rdata = VersionValue;
      OffsetHwcfg: begin
        global_rdata[7:0]   = 8'(Cfg.num_cores);
        global_rdata[15:8]  = 8'(Cfg.num_rings);
        global_rdata[23:16] = 8'(Cfg.num_contexts);
        global_rdata[31:24] = 8'(Cfg.num_key_slots);
      end
      OffsetCtrl: global_rdata[0] = ctrl_enable_q;
      OffsetStatus: begin
        global_rdata[0] = key_sweep_i;
        global_rdata[1] = ent_fail_i;
        global_rdata[2] = sched_idle_i;
        global_rdata[8+:Cfg.num_cores] = core_busy_i;
      end
      OffsetIrqStatus: global_rdata[NumRings-1:0] = irq_status_q;
      OffsetIrqEnable: global_rdata[NumRings-1:0] = irq_enable_q;
      OffsetErrInfo: begin
        global_rdata[7:0] = err_q.status;
        global_rdata[11:8] = err_q.ring;
        global_rdata[12] = err_q.ring_error;
        global_rdata[27:16] = err_q.index;
        global_rdata[31] = err_valid_q;
      end
      OffsetErrAddrLo: global_rdata = err_q.addr[31:0];
      OffsetErrAddrHi: global_rdata[AxiAddrBits-33:0] = err_q.addr[AxiAddrBits-1:32];
      default: begin
      end
    endcase
  end

  assign state_sel  = ring_state_i[ring_sel];
  assign active_sel = enable_q[ring_sel] && !state_sel.error && !state_sel.resetting;

  always_comb begin
    ring_rdata = '0;
    unique case (ring_offset)
      RingBaseLo: ring_rdata[31:6] = ring_base_q[ring_sel][31:6];
      RingBaseHi: ring_rdata[AxiAddrBits-33:0] = ring_base_q[ring_sel][AxiAddrBits-1:32];
      RingCqBaseLo: ring_rdata[31:4] = cq_base_q[ring_sel][31:4];
      RingCqBaseHi: ring_rdata[AxiAddrBits-33:0] = cq_base_q[ring_sel][AxiAddrBits-1:32];
      RingCfg: begin
        ring_rdata[3:0]   = size_q[ring_sel];
        ring_rdata[11:8]  = context_q[ring_sel];
        ring_rdata[17:16] = priority_q[ring_sel];
        ring_rdata[27:24] = weight_q[ring_sel];
      end
      RingCtrl: ring_rdata[0] = enable_q[ring_sel];
      RingState: begin
        ring_rdata[0] = active_sel;
        ring_rdata[1] = state_sel.busy;
        ring_rdata[2] = state_sel.aborting;
        ring_rdata[3] = state_sel.resetting;
        ring_rdata[4] = state_sel.error;
        ring_rdata[11:8] = state_sel.err_cause;
      end
      RingTail: ring_rdata[RingIndexBits-1:0] = tail_q[ring_sel];
      RingHead: ring_rdata[RingIndexBits-1:0] = state_sel.head;
      RingCqHead: ring_rdata[RingIndexBits-1:0] = cq_head_q[ring_sel];
      RingCqTail: ring_rdata[RingIndexBits-1:0] = state_sel.cq_tail;
      default: begin
      end
    endcase
  end

  always_comb begin
    context_rdata = '0;
    unique case (context_offset)
      2'd0: context_rdata[31:6] = window_base_q[context_sel][31:6];
      2'd1: context_rdata[AxiAddrBits-33:0] = window_base_q[context_sel][AxiAddrBits-1:32];
      2'd2: context_rdata[31:6] = window_limit_q[context_sel][31:6];
      default: context_rdata[AxiAddrBits-33:0] = window_limit_q[context_sel][AxiAddrBits-1:32];
    endcase
  end

  // Slot metadata only, the key store has no path that carries key words here
  always_comb begin
    key_rdata = '0;
    key_rdata[0] = key_meta_i[key_sel].valid;
    key_rdata[1] = key_meta_i[key_sel].pending;
    key_rdata[2] = key_meta_i[key_sel].usage.sign;
    key_rdata[3] = key_meta_i[key_sel].usage.ecdh;
    key_rdata[7:4] = key_meta_i[key_sel].owner;
    key_rdata[15:8] = key_meta_i[key_sel].curve;
    key_rdata[23:16] = key_meta_i[key_sel].generation;
  end

  always_comb begin
    reg_rsp = '0;
    if (area_global) begin
      reg_rsp.data = global_rdata;
    end else if (area_key) begin
      reg_rsp.data = key_rdata;
    end else if (area_ring && ring_offset <= RingCqTail) begin
      reg_rsp.data = ring_rdata;
    end else if (area_context) begin
      reg_rsp.data = context_rdata;
    end
  end

  logic unused_inputs;

  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == $past(
      |(irq_status_q & irq_enable_q)
  ))
  else $error("interrupt does not follow the enabled status bits");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !s_axil_bvalid || s_axil_bresp == 2'b00)
  else $error("register port answered an error");

  // A ring reset is answered only after a cycle with the reset at the scheduler and no write
  // pending there
  assert property (@(posedge clk_i) disable iff (!rst_ni) reset_write |=> !s_axil_bvalid)
  else $error("ring reset answered in the cycle it reaches the scheduler");
  assert property (@(posedge clk_i) disable iff (!rst_ni) response_hold_q && write_pending_i |=>
                   !s_axil_bvalid)
  else $error("ring reset answered while a result or record write was pending");

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring_checks
    ring_index_t outside;

    assign outside = (tail_q[ring] | cq_head_q[ring]) & ~index_mask(size_q[ring]);

    // Interrupt bits, a set never lost against a clear
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_irq_i[ring] |=> irq_status_q[ring])
    else $error("ring %0d interrupt lost", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     irq_status_q[ring] && !irq_clear[ring] |=> irq_status_q[ring])
    else $error("ring %0d interrupt cleared without a clear", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !irq_status_q[ring] && !ring_irq_i[ring] |=> !irq_status_q[ring])
    else $error("ring %0d interrupt set without a completion", ring);

    // Software pointers inside the ring, frozen by a ring reset and cleared at its end
    assert property (@(posedge clk_i) disable iff (!rst_ni) outside == '0)
    else $error("ring %0d pointer outside its ring", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ring_state_i[ring].resetting && !ring_reset_done_i[ring] |=>
                     $stable(
        tail_q[ring]
    ) && $stable(
        cq_head_q[ring]
    ) && $stable(
        enable_q[ring]
    ))
    else $error("ring %0d register written during its reset", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ring_state_i[ring].resetting |=> !ring_abort_o[ring] && !ring_reset_o[ring])
    else $error("ring %0d abort or reset sent during its reset", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ring_reset_done_i[ring] |=>
                     tail_q[ring] == '0 && cq_head_q[ring] == '0 && !enable_q[ring])
    else $error("ring %0d pointers left after its reset", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ring_reset_done_i[ring] |-> ring_state_i[ring].resetting && !enable_q[ring])
    else $error("ring %0d reset ended with RESETTING clear or the ring enabled", ring);

    // Configuration frozen while the ring is enabled or busy
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     enable_q[ring] || ring_state_i[ring].busy |=>
                     $stable(
        ring_base_q[ring]
    ) && $stable(
        cq_base_q[ring]
    ) && $stable(
        size_q[ring]
    ) && $stable(
        context_q[ring]
    ) && $stable(
        priority_q[ring]
    ) && $stable(
        weight_q[ring]
    ))
    else $error("ring %0d configuration changed while in use", ring);

    // An abort only outside the error, abort and reset states, and it leaves the ring disabled
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     ring_state_i[ring].error || ring_state_i[ring].aborting ||
                     ring_state_i[ring].resetting |=> !ring_abort_o[ring])
    else $error("ring %0d aborted in its error, abort or reset state", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_abort_o[ring] |-> !enable_q[ring])
    else $error("ring %0d still enabled after its abort", ring);
  end
`endif

endmodule
