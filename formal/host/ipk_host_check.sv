// Formal harness of ipk_host at two rings, with the AXI4-Lite port and the scheduler free
module ipk_host_check
  import ipk_pkg::*;
#(
    localparam ipk_cfg_t Cfg = '{
        num_cores: IpkCfg.num_cores,
        num_rings: 2,
        num_contexts: IpkCfg.num_contexts,
        num_key_slots: IpkCfg.num_key_slots,
        max_words: IpkCfg.max_words,
        rf_entries: IpkCfg.rf_entries,
        staging_words: IpkCfg.staging_words,
        ucode_depth: IpkCfg.ucode_depth,
        axi_addr_width: IpkCfg.axi_addr_width,
        axi_id_width: IpkCfg.axi_id_width,
        reg_addr_width: IpkCfg.reg_addr_width
    },
    localparam int unsigned Rings = Cfg.num_rings
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  s_axil_awvalid,
    input logic         [Cfg.reg_addr_width-1:0] s_axil_awaddr,
    input logic                                  s_axil_wvalid,
    input logic         [       RegDataBits-1:0] s_axil_wdata,
    input logic         [     RegDataBits/8-1:0] s_axil_wstrb,
    input logic                                  s_axil_bready,
    input logic                                  s_axil_arvalid,
    input logic         [Cfg.reg_addr_width-1:0] s_axil_araddr,
    input logic                                  s_axil_rready,
    input ring_state_t  [             Rings-1:0] ring_state_i,
    input logic         [             Rings-1:0] ring_irq_i,
    input logic         [             Rings-1:0] ring_reset_done_i,
    input logic                                  err_valid_i,
    input err_capture_t                          err_i,
    input logic                                  sched_idle_i,
    input logic                                  write_pending_i,
    input logic         [     Cfg.num_cores-1:0] core_busy_i,
    input key_meta_t    [ Cfg.num_key_slots-1:0] key_meta_i,
    input logic                                  key_sweep_i,
    input logic                                  ent_fail_i
);

  ring_cfg_t [Rings-1:0] ring_cfg;
  logic [Rings-1:0] ring_abort;
  logic [Rings-1:0] ring_reset;
  logic irq;
  logic bvalid;

  ipk_host #(
      .Cfg(Cfg)
  ) u_host (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (3'b000),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (3'b000),
      .s_axil_rvalid      (),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (),
      .s_axil_rresp       (),
      .fetch_enable_o     (),
      .ring_cfg_o         (ring_cfg),
      .ring_abort_o       (ring_abort),
      .ring_reset_o       (ring_reset),
      .ring_state_i       (ring_state_i),
      .ring_irq_i         (ring_irq_i),
      .ring_reset_done_i  (ring_reset_done_i),
      .err_valid_i        (err_valid_i),
      .err_i              (err_i),
      .sched_idle_i       (sched_idle_i),
      .write_pending_i    (write_pending_i),
      .core_busy_i        (core_busy_i),
      .windows_o          (),
      .key_zeroize_valid_o(),
      .key_zeroize_o      (),
      .key_meta_i         (key_meta_i),
      .key_sweep_i        (key_sweep_i),
      .ent_fail_i         (ent_fail_i),
      .irq_o              (irq)
  );

  // Start in reset, which may come again at any time
  logic start = 1'b1;

  always_ff @(posedge clk_i) begin
    start <= 1'b0;
  end

  always_comb begin
    if (start) begin
      assume (!rst_ni);
    end
  end

  function automatic ring_index_t index_mask(logic [RingSizeBits-1:0] size);
    return ring_index_t'((1 << size) - 1);
  endfunction

  // Fields that ipk_host stores. The address bits below the alignment are constant 0, and the
  // solver would otherwise see them as free in the first cycles after reset.
  typedef logic [AxiAddrBits-7+AxiAddrBits-5+RingSizeBits+ContextIdBits+RingPriorityBits+RingWeightBits-1:0] locked_t;
  typedef logic [$bits(locked_t)+1+2*RingIndexBits-1:0] stored_t;

  function automatic locked_t locked_fields(ring_cfg_t cfg);
    return {
      cfg.ring_base[AxiAddrBits-1:6],
      cfg.cq_base[AxiAddrBits-1:4],
      cfg.size,
      cfg.context_id,
      cfg.ring_priority,
      cfg.weight
    };
  endfunction

  function automatic stored_t stored_fields(ring_cfg_t cfg);
    return {locked_fields(cfg), cfg.enable, cfg.tail, cfg.cq_head};
  endfunction

  // Register writes as the register block performs them
  logic [Rings-1:0] tail_write;
  logic [Rings-1:0] cq_head_write;
  logic [Rings-1:0] cfg_write;
  logic [Rings-1:0] irq_clear;

  always_comb begin
    for (int ring = 0; ring < Rings; ring++) begin
      tail_write[ring] = u_host.ring_write[ring] && u_host.ring_offset == 4'h7;
      cq_head_write[ring] = u_host.ring_write[ring] && u_host.ring_offset == 4'h9;
      cfg_write[ring] = u_host.ring_write[ring] && u_host.ring_offset == 4'h4;
      irq_clear[ring] = u_host.write_irq_status && u_host.wdata[ring];
    end
  end

  // Previous cycle
  ring_cfg_t [Rings-1:0] cfg_q;
  ring_state_t [Rings-1:0] state_q;
  logic [Rings-1:0] irq_set_q;
  logic [Rings-1:0] irq_clear_q;
  logic [Rings-1:0] irq_write_clear_q;
  logic [Rings-1:0] reset_done_q;
  logic [Rings-1:0] tail_write_q;
  logic [Rings-1:0] cq_head_write_q;
  logic [Rings-1:0] cfg_write_q;
  logic [Rings-1:0] status_q;
  logic irq_expect_q;
  logic reset_sent_q;
  logic hold_q;
  logic write_pending_q;
  logic running_q;

  // Plain copies without reset, so they hold exactly the last cycle's values
  always_ff @(posedge clk_i) begin
    cfg_q <= ring_cfg;
    state_q <= ring_state_i;
    irq_set_q <= ring_irq_i;
    irq_clear_q <= irq_clear | ring_reset_done_i;
    irq_write_clear_q <= irq_clear;
    reset_done_q <= ring_reset_done_i;
    tail_write_q <= tail_write;
    cq_head_write_q <= cq_head_write;
    cfg_write_q <= cfg_write;
    status_q <= u_host.irq_status_q;
    irq_expect_q <= |(u_host.irq_status_q & u_host.irq_enable_q);
    reset_sent_q <= |ring_reset;
    hold_q <= u_host.response_hold_q;
    write_pending_q <= write_pending_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  logic checking;

  assign checking = !start && rst_ni && running_q;

  for (genvar ring = 0; ring < Rings; ring++) begin : g_ring
    ring_cfg_t cfg;
    ring_cfg_t old;
    logic [RegDataBits-1:0] status;

    assign cfg = ring_cfg[ring];
    assign old = cfg_q[ring];

    // Interrupt bits: a set is never lost against a clear, and nothing else moves a bit
    assert property (@(posedge clk_i) !checking || !irq_set_q[ring] || u_host.irq_status_q[ring]);
    assert property (@(posedge clk_i) !checking || !status_q[ring] || u_host.irq_status_q[ring] ||
                     irq_clear_q[ring]);
    assert property (@(posedge clk_i) !checking || status_q[ring] || !u_host.irq_status_q[ring] ||
                     irq_set_q[ring]);

    // Software pointers stay inside the ring
    assert property (@(posedge clk_i) !checking || ((cfg.tail | cfg.cq_head) & ~index_mask(
        cfg.size
    )) == '0);

    // Pointers move only by their own writes or the end of a ring reset, and a ring in reset
    // takes no write
    assert property (@(posedge clk_i) !checking || cfg.tail == old.tail || reset_done_q[ring] ||
                     tail_write_q[ring] || cfg_write_q[ring]);
    assert property (@(posedge clk_i) !checking || cfg.cq_head == old.cq_head || reset_done_q[ring] ||
                     cq_head_write_q[ring] || cfg_write_q[ring]);
    assert property (@(posedge clk_i) !checking || !state_q[ring].resetting || reset_done_q[ring] ||
                     (stored_fields(
        cfg
    ) == stored_fields(
        old
    ) && !ring_abort[ring] && !ring_reset[ring]));
    assert property (@(posedge clk_i) !checking || !reset_done_q[ring] ||
                     (cfg.tail == '0 && cfg.cq_head == '0 && !cfg.enable));

    // Ring addresses and configuration are frozen while the ring is enabled or busy
    assert property (@(posedge clk_i) !checking || !(old.enable || state_q[ring].busy) ||
                     locked_fields(
        cfg
    ) == locked_fields(
        old
    ));

    // A reset leaves a disabled ring
    assert property (@(posedge clk_i) !checking || !ring_reset[ring] || !cfg.enable);

    // An abort leaves a disabled ring, and never for a ring in error, aborting or in reset
    assert property (@(posedge clk_i) !checking || !ring_abort[ring] ||
                     (!cfg.enable && !state_q[ring].error && !state_q[ring].aborting &&
                      !state_q[ring].resetting));

    // Reach: a set and a clear of one bit in the same cycle, and a smaller ring over a tail
    // that lay outside it
    cover property (@(posedge clk_i) checking && irq_set_q[ring] && irq_write_clear_q[ring] &&
                    u_host.irq_status_q[ring]);
    cover property (@(posedge clk_i) checking && cfg_write_q[ring] && cfg.size < old.size &&
                    (old.tail & ~index_mask(
        cfg.size
    )) != '0);
  end

  // The interrupt output follows the enabled status bits one cycle later
  assert property (@(posedge clk_i) !checking || irq == irq_expect_q);

  // A ring reset is answered neither in the cycle it reaches the scheduler nor after a cycle
  // in which the scheduler still had a completion record pending
  assert property (@(posedge clk_i) !checking || !(|ring_reset && bvalid));
  assert property (@(posedge clk_i) !checking || !(hold_q && write_pending_q && bvalid));
  assert property (@(posedge clk_i) !checking || !(|ring_reset) || u_host.response_hold_q);

  // Reach: a ring reset held by a pending record, and one answered after the hold
  cover property (@(posedge clk_i) checking && reset_sent_q && write_pending_q &&
                  u_host.response_hold_q);
  cover property (@(posedge clk_i) checking && hold_q && !write_pending_q && bvalid);

endmodule
