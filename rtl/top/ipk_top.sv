// Ilfracombe-PKA top level: register port, bus manager, scheduler, key slots, entropy and
// four scalar-multiplication cores on one clock, with the reset released through a
// synchronizer so that no port takes a transfer until every unit is out of reset.
module ipk_top
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Register port
    input  logic                          s_axil_awvalid,
    output logic                          s_axil_awready,
    input  logic [Cfg.reg_addr_width-1:0] s_axil_awaddr,
    input  logic [                   2:0] s_axil_awprot,
    input  logic                          s_axil_wvalid,
    output logic                          s_axil_wready,
    input  logic [       RegDataBits-1:0] s_axil_wdata,
    input  logic [     RegDataBits/8-1:0] s_axil_wstrb,
    output logic                          s_axil_bvalid,
    input  logic                          s_axil_bready,
    output logic [                   1:0] s_axil_bresp,
    input  logic                          s_axil_arvalid,
    output logic                          s_axil_arready,
    input  logic [Cfg.reg_addr_width-1:0] s_axil_araddr,
    input  logic [                   2:0] s_axil_arprot,
    output logic                          s_axil_rvalid,
    input  logic                          s_axil_rready,
    output logic [       RegDataBits-1:0] s_axil_rdata,
    output logic [                   1:0] s_axil_rresp,
    // Memory port
    output logic                          m_axi_awvalid,
    input  logic                          m_axi_awready,
    output logic [  Cfg.axi_id_width-1:0] m_axi_awid,
    output logic [Cfg.axi_addr_width-1:0] m_axi_awaddr,
    output logic [                   7:0] m_axi_awlen,
    output logic [                   2:0] m_axi_awsize,
    output logic [                   1:0] m_axi_awburst,
    output logic [                   3:0] m_axi_awcache,
    output logic [                   2:0] m_axi_awprot,
    output logic                          m_axi_wvalid,
    input  logic                          m_axi_wready,
    output logic [       AxiDataBits-1:0] m_axi_wdata,
    output logic [     AxiDataBits/8-1:0] m_axi_wstrb,
    output logic                          m_axi_wlast,
    input  logic                          m_axi_bvalid,
    output logic                          m_axi_bready,
    input  logic [  Cfg.axi_id_width-1:0] m_axi_bid,
    input  logic [                   1:0] m_axi_bresp,
    output logic                          m_axi_arvalid,
    input  logic                          m_axi_arready,
    output logic [  Cfg.axi_id_width-1:0] m_axi_arid,
    output logic [Cfg.axi_addr_width-1:0] m_axi_araddr,
    output logic [                   7:0] m_axi_arlen,
    output logic [                   2:0] m_axi_arsize,
    output logic [                   1:0] m_axi_arburst,
    output logic [                   3:0] m_axi_arcache,
    output logic [                   2:0] m_axi_arprot,
    input  logic                          m_axi_rvalid,
    output logic                          m_axi_rready,
    input  logic [  Cfg.axi_id_width-1:0] m_axi_rid,
    input  logic [       AxiDataBits-1:0] m_axi_rdata,
    input  logic [                   1:0] m_axi_rresp,
    input  logic                          m_axi_rlast,
    // Entropy
    input  logic                          ent_valid_i,
    output logic                          ent_ready_o,
    input  logic [                  31:0] ent_data_i,
    input  logic                          ent_health_fail_i,
    output logic                          irq_o
);

  localparam int unsigned NumCores = Cfg.num_cores;

  // Reset
  logic rst_n;

  ipk_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // Port handshakes are gated with the released reset, so no port can take or offer a
  // transfer before every unit behind it has left reset, whatever its flops held at power-up
  logic unit_s_axil_awready;
  logic unit_s_axil_wready;
  logic unit_s_axil_arready;
  logic unit_s_axil_bvalid;
  logic unit_s_axil_rvalid;
  logic unit_m_axi_awvalid;
  logic unit_m_axi_wvalid;
  logic unit_m_axi_arvalid;
  logic unit_m_axi_bready;
  logic unit_m_axi_rready;
  logic unit_ent_ready;
  logic unit_irq;

  assign s_axil_awready = unit_s_axil_awready && rst_n;
  assign s_axil_wready = unit_s_axil_wready && rst_n;
  assign s_axil_arready = unit_s_axil_arready && rst_n;
  assign s_axil_bvalid = unit_s_axil_bvalid && rst_n;
  assign s_axil_rvalid = unit_s_axil_rvalid && rst_n;
  assign m_axi_awvalid = unit_m_axi_awvalid && rst_n;
  assign m_axi_wvalid = unit_m_axi_wvalid && rst_n;
  assign m_axi_arvalid = unit_m_axi_arvalid && rst_n;
  assign m_axi_bready = unit_m_axi_bready && rst_n;
  assign m_axi_rready = unit_m_axi_rready && rst_n;
  assign ent_ready_o = unit_ent_ready && rst_n;
  assign irq_o = unit_irq && rst_n;

  // Host to scheduler and key slots
  logic fetch_enable;
  ring_cfg_t [Cfg.num_rings-1:0] ring_cfg;
  logic [Cfg.num_rings-1:0] ring_abort;
  logic [Cfg.num_rings-1:0] ring_reset;
  ring_state_t [Cfg.num_rings-1:0] ring_state;
  logic [Cfg.num_rings-1:0] ring_irq;
  logic [Cfg.num_rings-1:0] ring_reset_done;
  logic err_valid;
  err_capture_t err;
  logic sched_idle;
  logic write_pending;
  logic [NumCores-1:0] core_busy;
  dma_window_t [Cfg.num_contexts-1:0] windows;
  logic key_zeroize_valid;
  key_zeroize_t key_zeroize;
  key_meta_t [Cfg.num_key_slots-1:0] key_meta;
  logic key_sweep;
  logic entropy_fail;

  ipk_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (unit_s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (unit_s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (unit_s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (unit_s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (unit_s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .fetch_enable_o     (fetch_enable),
      .ring_cfg_o         (ring_cfg),
      .ring_abort_o       (ring_abort),
      .ring_reset_o       (ring_reset),
      .ring_state_i       (ring_state),
      .ring_irq_i         (ring_irq),
      .ring_reset_done_i  (ring_reset_done),
      .err_valid_i        (err_valid),
      .err_i              (err),
      .sched_idle_i       (sched_idle),
      .write_pending_i    (write_pending),
      .core_busy_i        (core_busy),
      .windows_o          (windows),
      .key_zeroize_valid_o(key_zeroize_valid),
      .key_zeroize_o      (key_zeroize),
      .key_meta_i         (key_meta),
      .key_sweep_i        (key_sweep),
      .ent_fail_i         (entropy_fail),
      .irq_o              (unit_irq)
  );

  // Scheduler to bus manager
  logic rd_cmd_valid;
  logic rd_cmd_ready;
  dma_cmd_t rd_cmd;
  logic rd_data_valid;
  logic rd_data_ready;
  dma_rd_data_t rd_data;
  logic wr_cmd_valid;
  logic wr_cmd_ready;
  dma_cmd_t wr_cmd;
  logic wr_data_valid;
  logic wr_data_ready;
  dma_wr_data_t wr_data;
  logic wr_rsp_valid;
  logic wr_rsp_ready;
  dma_wr_rsp_t wr_rsp;

  ipk_dma #(
      .Cfg(Cfg)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .windows_i      (windows),
      .rd_cmd_valid_i (rd_cmd_valid),
      .rd_cmd_ready_o (rd_cmd_ready),
      .rd_cmd_i       (rd_cmd),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .rd_data_o      (rd_data),
      .wr_cmd_valid_i (wr_cmd_valid),
      .wr_cmd_ready_o (wr_cmd_ready),
      .wr_cmd_i       (wr_cmd),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_ready_i (wr_rsp_ready),
      .wr_rsp_o       (wr_rsp),
      .m_axi_awvalid  (unit_m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (unit_m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (unit_m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (unit_m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (unit_m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  // Scheduler to cores
  logic [NumCores-1:0] stage_wr_valid;
  logic [NumCores-1:0] stage_wr_ready;
  stage_wr_t [NumCores-1:0] stage_wr;
  logic [NumCores-1:0] stage_rd_valid;
  logic [NumCores-1:0] stage_rd_ready;
  stage_rd_req_t [NumCores-1:0] stage_rd;
  logic [NumCores-1:0] stage_rd_data_valid;
  stage_rd_data_t [NumCores-1:0] stage_rd_data;
  logic [NumCores-1:0][1:0] bank_free;
  logic [NumCores-1:0] dispatch_valid;
  logic [NumCores-1:0] dispatch_ready;
  dispatch_cmd_t [NumCores-1:0] dispatch;
  logic [NumCores-1:0] kill_valid;
  logic [NumCores-1:0] kill_ready;
  dispatch_kill_t [NumCores-1:0] kill;
  logic [NumCores-1:0] done_valid;
  logic [NumCores-1:0] done_ready;
  core_done_t [NumCores-1:0] done;
  logic [NumCores-1:0] release_valid;
  logic [NumCores-1:0] release_ready;
  logic [NumCores-1:0] release_bank;
  logic [NumCores-1:0] core_busy_raw;

  // Scheduler to key slots
  logic key_reserve_valid;
  logic key_reserve_ready;
  key_reserve_t key_reserve;
  logic key_grant_valid;
  logic key_grant_denied;
  key_generation_t key_grant_generation;

  ipk_sched #(
      .Cfg(Cfg)
  ) u_sched (
      .clk_i                 (clk_i),
      .rst_ni                (rst_n),
      .fetch_enable_i        (fetch_enable),
      .ring_cfg_i            (ring_cfg),
      .ring_abort_i          (ring_abort),
      .ring_reset_i          (ring_reset),
      .ring_state_o          (ring_state),
      .ring_irq_o            (ring_irq),
      .ring_reset_done_o     (ring_reset_done),
      .err_valid_o           (err_valid),
      .err_o                 (err),
      .idle_o                (sched_idle),
      .write_pending_o       (write_pending),
      .core_busy_o           (core_busy),
      .windows_i             (windows),
      .rd_cmd_valid_o        (rd_cmd_valid),
      .rd_cmd_ready_i        (rd_cmd_ready),
      .rd_cmd_o              (rd_cmd),
      .rd_data_valid_i       (rd_data_valid),
      .rd_data_ready_o       (rd_data_ready),
      .rd_data_i             (rd_data),
      .wr_cmd_valid_o        (wr_cmd_valid),
      .wr_cmd_ready_i        (wr_cmd_ready),
      .wr_cmd_o              (wr_cmd),
      .wr_data_valid_o       (wr_data_valid),
      .wr_data_ready_i       (wr_data_ready),
      .wr_data_o             (wr_data),
      .wr_rsp_valid_i        (wr_rsp_valid),
      .wr_rsp_ready_o        (wr_rsp_ready),
      .wr_rsp_i              (wr_rsp),
      .stage_wr_valid_o      (stage_wr_valid),
      .stage_wr_ready_i      (stage_wr_ready),
      .stage_wr_o            (stage_wr),
      .stage_rd_valid_o      (stage_rd_valid),
      .stage_rd_ready_i      (stage_rd_ready),
      .stage_rd_o            (stage_rd),
      .stage_rd_data_valid_i (stage_rd_data_valid),
      .stage_rd_data_i       (stage_rd_data),
      .bank_free_i           (bank_free),
      .dispatch_valid_o      (dispatch_valid),
      .dispatch_ready_i      (dispatch_ready),
      .dispatch_o            (dispatch),
      .kill_valid_o          (kill_valid),
      .kill_ready_i          (kill_ready),
      .kill_o                (kill),
      .done_valid_i          (done_valid),
      .done_ready_o          (done_ready),
      .done_i                (done),
      .release_valid_o       (release_valid),
      .release_ready_i       (release_ready),
      .release_bank_o        (release_bank),
      .busy_i                (core_busy_raw),
      .key_meta_i            (key_meta),
      .key_sweep_i           (key_sweep),
      .key_zeroize_valid_i   (key_zeroize_valid),
      .key_zeroize_i         (key_zeroize),
      .key_reserve_valid_o   (key_reserve_valid),
      .key_reserve_ready_i   (key_reserve_ready),
      .key_reserve_o         (key_reserve),
      .key_grant_valid_i     (key_grant_valid),
      .key_grant_denied_i    (key_grant_denied),
      .key_grant_generation_i(key_grant_generation)
  );

  // Key slots
  logic [NumCores-1:0] key_req_valid;
  logic [NumCores-1:0] key_req_ready;
  key_req_t [NumCores-1:0] key_req;
  logic [NumCores-1:0] key_rsp_valid;
  key_rsp_t [NumCores-1:0] key_rsp;

  ipk_keys #(
      .Cfg(Cfg)
  ) u_keys (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .req_valid_i       (key_req_valid),
      .req_ready_o       (key_req_ready),
      .req_i             (key_req),
      .rsp_valid_o       (key_rsp_valid),
      .rsp_o             (key_rsp),
      .reserve_valid_i   (key_reserve_valid),
      .reserve_ready_o   (key_reserve_ready),
      .reserve_i         (key_reserve),
      .grant_valid_o     (key_grant_valid),
      .grant_denied_o    (key_grant_denied),
      .grant_generation_o(key_grant_generation),
      .zeroize_valid_i   (key_zeroize_valid),
      .zeroize_i         (key_zeroize),
      .meta_o            (key_meta),
      .sweep_o           (key_sweep)
  );

  // Entropy
  logic [NumCores-1:0] rng_valid;
  logic [NumCores-1:0] rng_ready;
  rng_rsp_t [NumCores-1:0] rng;

  ipk_rng #(
      .Cfg(Cfg)
  ) u_rng (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .ent_valid_i      (ent_valid_i),
      .ent_ready_o      (unit_ent_ready),
      .ent_data_i       (ent_data_i),
      .ent_health_fail_i(ent_health_fail_i),
      .rng_valid_o      (rng_valid),
      .rng_ready_i      (rng_ready),
      .rng_o            (rng),
      .entropy_fail_o   (entropy_fail)
  );

  // Cores
  for (genvar core = 0; core < NumCores; core++) begin : g_core
    // Multiplier activity is observed by the testbench only
    logic row_issue;
    logic row_dummy;
    logic unused_activity;

    assign unused_activity = row_issue ^ row_dummy;

    ipk_core #(
        .Cfg(Cfg)
    ) u_core (
        .clk_i                (clk_i),
        .rst_ni               (rst_n),
        .stage_wr_valid_i     (stage_wr_valid[core]),
        .stage_wr_ready_o     (stage_wr_ready[core]),
        .stage_wr_i           (stage_wr[core]),
        .stage_rd_valid_i     (stage_rd_valid[core]),
        .stage_rd_ready_o     (stage_rd_ready[core]),
        .stage_rd_i           (stage_rd[core]),
        .stage_rd_data_valid_o(stage_rd_data_valid[core]),
        .stage_rd_data_o      (stage_rd_data[core]),
        .bank_free_o          (bank_free[core]),
        .dispatch_valid_i     (dispatch_valid[core]),
        .dispatch_ready_o     (dispatch_ready[core]),
        .dispatch_i           (dispatch[core]),
        .kill_valid_i         (kill_valid[core]),
        .kill_ready_o         (kill_ready[core]),
        .kill_i               (kill[core]),
        .done_valid_o         (done_valid[core]),
        .done_ready_i         (done_ready[core]),
        .done_o               (done[core]),
        .release_valid_i      (release_valid[core]),
        .release_ready_o      (release_ready[core]),
        .release_bank_i       (release_bank[core]),
        .busy_o               (core_busy_raw[core]),
        .key_req_valid_o      (key_req_valid[core]),
        .key_req_ready_i      (key_req_ready[core]),
        .key_req_o            (key_req[core]),
        .key_rsp_valid_i      (key_rsp_valid[core]),
        .key_rsp_i            (key_rsp[core]),
        .rng_valid_i          (rng_valid[core]),
        .rng_ready_o          (rng_ready[core]),
        .rng_i                (rng[core]),
        .entropy_fail_i       (entropy_fail),
        .row_issue_o          (row_issue),
        .row_dummy_o          (row_dummy)
    );
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("register port ready in reset");
  assert property (@(posedge clk_i) !rst_n |-> !m_axi_awvalid && !m_axi_arvalid && !m_axi_wvalid)
  else $error("memory request in reset");
`endif

endmodule
