// Register block testbench: every register against a model written from the register map
module tb_host;
  import ipk_pkg::*;

  localparam ipk_cfg_t Cfg = IpkCfg;
  localparam int unsigned NumRings = Cfg.num_rings;
  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned NumSlots = Cfg.num_key_slots;

  logic clk;
  logic rst_n;

  logic awvalid;
  logic awready;
  logic [15:0] awaddr;
  logic wvalid;
  logic wready;
  logic [31:0] wdata;
  logic [3:0] wstrb;
  logic bvalid;
  logic bready;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [15:0] araddr;
  logic rvalid;
  logic rready;
  logic [31:0] rdata;
  logic [1:0] rresp;

  logic fetch_enable;
  ring_cfg_t [NumRings-1:0] ring_cfg;
  logic [NumRings-1:0] ring_abort;
  logic [NumRings-1:0] ring_reset;
  ring_state_t [NumRings-1:0] ring_state;
  logic [NumRings-1:0] ring_irq;
  logic [NumRings-1:0] ring_reset_done;
  logic err_valid;
  err_capture_t err;
  logic sched_idle;
  logic write_pending;
  logic [Cfg.num_cores-1:0] core_busy;
  dma_window_t [NumContexts-1:0] windows;
  logic key_zeroize_valid;
  key_zeroize_t key_zeroize;
  key_meta_t [NumSlots-1:0] key_meta;
  logic key_sweep;
  logic ent_fail;
  logic irq;

  ipk_host dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_awaddr      (awaddr),
      .s_axil_awprot      (3'b000),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (wstrb),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_bresp       (bresp),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_araddr      (araddr),
      .s_axil_arprot      (3'b000),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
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
      .ent_fail_i         (ent_fail),
      .irq_o              (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("FAIL %0t %s", $time, what);
    end
  endtask

  // Responses are never SLVERR or DECERR
  always @(posedge clk) begin
    if (rst_n && bvalid) check(bresp == 2'b00, "bresp OKAY");
    if (rst_n && rvalid) check(rresp == 2'b00, "rresp OKAY");
  end

  // Zeroize commands seen at the key store
  int unsigned  zeroize_count;
  key_zeroize_t zeroize_last;
  always @(posedge clk) begin
    if (rst_n && key_zeroize_valid) begin
      zeroize_count++;
      zeroize_last = key_zeroize;
    end
  end

  logic [NumRings-1:0] abort_seen;
  logic [NumRings-1:0] reset_seen;
  always @(posedge clk) begin
    if (rst_n) begin
      abort_seen |= ring_abort;
      reset_seen |= ring_reset;
    end
  end

  int unsigned max_wait;

  // Bus driver with random channel order and response back-pressure. Inputs change and
  // outputs are sampled at the falling edge, so a handshake seen there completes at the
  // next rising edge.
  task automatic axil_write(input logic [15:0] address, input logic [31:0] data,
                            input logic [3:0] strobe = 4'hf);
    int unsigned order;
    int unsigned aw_delay;
    int unsigned w_delay;
    order = $urandom % 3;
    aw_delay = (order == 1) ? 1 + $urandom % 4 : 0;
    w_delay = (order == 2) ? 1 + $urandom % 4 : 0;
    @(negedge clk);
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = address;
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
        awaddr  = $urandom;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strobe;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
      begin
        repeat ($urandom % max_wait) @(negedge clk);
        bready = 1'b1;
        while (!bvalid) @(negedge clk);
        @(negedge clk);
        bready = 1'b0;
      end
    join
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data);
    @(negedge clk);
    fork
      begin
        arvalid = 1'b1;
        araddr  = address;
        while (!arready) @(negedge clk);
        @(negedge clk);
        arvalid = 1'b0;
        araddr  = $urandom;
      end
      begin
        repeat ($urandom % max_wait) @(negedge clk);
        rready = 1'b1;
        while (!rvalid) @(negedge clk);
        data = rdata;
        @(negedge clk);
        rready = 1'b0;
      end
    join
  endtask

  task automatic expect_read(input logic [15:0] address, input logic [31:0] expected,
                             input string what);
    logic [31:0] value;
    axil_read(address, value);
    check(value == expected, $sformatf(
          "%s: read %04x = %08x, expected %08x", what, address, value, expected));
  endtask

  // Register model
  logic [31:0] model_ring[NumRings][11];
  logic [31:0] model_context[NumContexts][4];
  logic [31:0] model_irq_enable;
  logic [31:0] model_ctrl;

  function automatic logic [15:0] ring_address(int ring, int word);
    return 16'h1000 + 16'(ring * 'h40) + 16'(word * 4);
  endfunction

  function automatic logic [15:0] context_address(int context_id, int word);
    return 16'h2000 + 16'(context_id * 'h10) + 16'(word * 4);
  endfunction

  function automatic void model_reset();
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int word = 0; word < 11; word++) model_ring[ring][word] = '0;
      model_ring[ring][4] = 32'h0100_0002;
    end
    for (int context_id = 0; context_id < NumContexts; context_id++) begin
      for (int word = 0; word < 4; word++) model_context[context_id][word] = '0;
    end
    model_irq_enable = '0;
    model_ctrl = '0;
  endfunction

  // Value stored by a full write to a ring register that is open for configuration
  function automatic logic [31:0] ring_store(int ring, int word, logic [31:0] value);
    logic [31:0] stored;
    int size;
    size = model_ring[ring][4][3:0];
    case (word)
      0: stored = value & 32'hffff_ffc0;
      1: stored = value & 32'h0000_00ff;
      2: stored = value & 32'hffff_fff0;
      3: stored = value & 32'h0000_00ff;
      4: begin
        stored = value & 32'h0f03_0f0f;
        if (stored[3:0] < 2) stored[3:0] = 2;
        if (stored[3:0] > 12) stored[3:0] = 12;
        if (stored[27:24] == 0) stored[27:24] = 1;
      end
      5: stored = value & 32'h1;
      7, 9: stored = value & ((1 << size) - 1);
      default: stored = model_ring[ring][word];
    endcase
    return stored;
  endfunction

  // A RING_CFG write takes RING_TAIL and RING_CQ_HEAD modulo the new entry count
  function automatic void model_resize(int ring);
    model_ring[ring][7] &= (1 << model_ring[ring][4][3:0]) - 1;
    model_ring[ring][9] &= (1 << model_ring[ring][4][3:0]) - 1;
  endfunction

  function automatic logic [31:0] ring_state_word(int ring);
    logic [31:0] value;
    value = '0;
    value[0] = model_ring[ring][5][0] && !ring_state[ring].error && !ring_state[ring].resetting;
    value[1] = ring_state[ring].busy;
    value[2] = ring_state[ring].aborting;
    value[3] = ring_state[ring].resetting;
    value[4] = ring_state[ring].error;
    value[11:8] = ring_state[ring].err_cause;
    return value;
  endfunction

  function automatic logic [31:0] ring_expected(int ring, int word);
    case (word)
      6: return ring_state_word(ring);
      8: return 32'(ring_state[ring].head);
      10: return 32'(ring_state[ring].cq_tail);
      default: return model_ring[ring][word];
    endcase
  endfunction

  task automatic check_all_rings(input string what);
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int word = 0; word < 11; word++) begin
        expect_read(ring_address(ring, word), ring_expected(ring, word), what);
      end
      check(ring_cfg[ring].ring_base == {model_ring[ring][1][7:0], model_ring[ring][0]},
            "ring base to scheduler");
      check(ring_cfg[ring].cq_base == {model_ring[ring][3][7:0], model_ring[ring][2]},
            "queue base to scheduler");
      check(ring_cfg[ring].size == model_ring[ring][4][3:0], "size to scheduler");
      check(ring_cfg[ring].context_id == model_ring[ring][4][11:8], "context to scheduler");
      check(ring_cfg[ring].ring_priority == model_ring[ring][4][17:16], "priority to scheduler");
      check(ring_cfg[ring].weight == model_ring[ring][4][27:24], "weight to scheduler");
      check(ring_cfg[ring].enable == model_ring[ring][5][0], "enable to scheduler");
      check(ring_cfg[ring].tail == model_ring[ring][7][11:0], "tail to scheduler");
      check(ring_cfg[ring].cq_head == model_ring[ring][9][11:0], "queue head to scheduler");
    end
  endtask

  task automatic check_all_contexts(input string what);
    for (int context_id = 0; context_id < NumContexts; context_id++) begin
      for (int word = 0; word < 4; word++) begin
        expect_read(context_address(context_id, word), model_context[context_id][word], what);
      end
      check(
          windows[context_id].base == {model_context[context_id][1][7:0],
                                         model_context[context_id][0]},
          "window base");
      check(
          windows[context_id].limit == {model_context[context_id][3][7:0],
                                          model_context[context_id][2]},
          "window limit");
    end
  endtask

  function automatic logic [31:0] key_meta_word(int slot);
    logic [31:0] value;
    value = '0;
    value[0] = key_meta[slot].valid;
    value[1] = key_meta[slot].pending;
    value[2] = key_meta[slot].usage.sign;
    value[3] = key_meta[slot].usage.ecdh;
    value[7:4] = key_meta[slot].owner;
    value[15:8] = key_meta[slot].curve;
    value[23:16] = key_meta[slot].generation;
    return value;
  endfunction

  function automatic logic [31:0] status_word();
    return {20'b0, 4'(core_busy), 5'b0, sched_idle, ent_fail, key_sweep};
  endfunction

  task automatic check_globals(input string what);
    expect_read(16'h000, 32'h4950_4b41, {what, " ID"});
    expect_read(16'h004, 32'h0001_0000, {what, " VERSION"});
    expect_read(16'h008, 32'h2010_1004, {what, " HWCFG"});
    expect_read(16'h010, model_ctrl, {what, " CTRL"});
    expect_read(16'h014, status_word(), {what, " STATUS"});
    expect_read(16'h01c, model_irq_enable, {what, " IRQ_ENABLE"});
    expect_read(16'h030, 32'h0, {what, " KEY_CMD"});
  endtask

  task automatic do_reset(input int unsigned cycles);
    rst_n   = 1'b0;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b0;
    rready  = 1'b0;
    repeat (cycles) @(posedge clk);
    check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
          "no handshake while in reset");
    model_reset();
    abort_seen = '0;
    reset_seen = '0;
    #1 rst_n = 1'b1;
  endtask

  // Unmapped offsets inside and outside the four areas
  function automatic logic [15:0] unmapped_address();
    case ($urandom % 6)
      0: return 16'h0034 + 16'(4 * ($urandom % 50));
      1: return 16'h000c;
      2: return 16'h0180 + 16'(4 * ($urandom % 700));
      3: return 16'h102c + 16'('h40 * ($urandom % 16)) + 16'(4 * ($urandom % 5));
      4: return 16'h2100 + 16'(4 * ($urandom % 1000));
      default: return 16'h4000 + 16'($urandom % 16'hc000);
    endcase
  endfunction

  initial begin
    logic [31:0] value;
    void'($urandom(32'h1057_0001));
    errors = 0;
    checks = 0;
    max_wait = 4;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    araddr = '0;
    wdata = '0;
    wstrb = '0;
    ring_state = '0;
    ring_irq = '0;
    ring_reset_done = '0;
    err_valid = 1'b0;
    err = '0;
    sched_idle = 1'b1;
    write_pending = 1'b0;
    core_busy = '0;
    key_sweep = 1'b1;
    ent_fail = 1'b0;
    for (int slot = 0; slot < NumSlots; slot++) key_meta[slot] = key_meta_t'({$urandom, $urandom});

    // Access in the first cycle after reset
    $display("phase: %s", "Access in the first cycle after reset");
    do_reset(5);
    arvalid = 1'b1;
    araddr  = 16'h000;
    rready  = 1'b1;
    #1 check(arready, "read taken in the first cycle after release");
    forever begin
      @(negedge clk);
      if (arready) break;
    end
    @(negedge clk);
    arvalid = 1'b0;
    forever begin
      if (rvalid) break;
      @(negedge clk);
    end
    check(rdata == 32'h4950_4b41, "first read after reset returns ID");
    @(negedge clk);
    rready = 1'b0;

    // Reset values
    $display("phase: %s", "Reset values");
    check_globals("reset");
    expect_read(16'h014, 32'h0000_0005, "STATUS after reset");
    expect_read(16'h018, 32'h0, "IRQ_STATUS after reset");
    expect_read(16'h020, 32'h0, "ERR_INFO after reset");
    expect_read(16'h024, 32'h0, "ERR_ADDR_LO after reset");
    expect_read(16'h028, 32'h0, "ERR_ADDR_HI after reset");
    check_all_rings("reset");
    check_all_contexts("reset");
    check(!fetch_enable && !irq, "enable and irq low after reset");

    // Slot metadata view
    $display("phase: %s", "Slot metadata view");
    for (int slot = 0; slot < NumSlots; slot++) begin
      expect_read(16'h100 + 16'(4 * slot), key_meta_word(slot), "KEY_META");
    end

    // Random full writes to every register of every ring and context
    $display("phase: %s", "Random full writes to every register of every ring and context");
    for (int ring = 0; ring < NumRings; ring++) begin
      for (int word = 0; word < 11; word++) begin
        if (word == 5 || word == 6 || word == 8 || word == 10) continue;
        value = $urandom;
        axil_write(ring_address(ring, word), value);
        model_ring[ring][word] = ring_store(ring, word, value);
        if (word == 4) model_resize(ring);
      end
    end
    for (int context_id = 0; context_id < NumContexts; context_id++) begin
      for (int word = 0; word < 4; word++) begin
        value = $urandom;
        axil_write(context_address(context_id, word), value);
        model_context[context_id][word] = value & ((word % 2 == 0) ? 32'hffff_ffc0 : 32'hff);
      end
    end
    check_all_rings("after writes");
    check_all_contexts("after writes");

    // Scheduler state shows through RING_STATE, RING_HEAD and RING_CQ_TAIL
    $display("phase: %s", "Scheduler state shows through RING_STATE, RING_HEAD and RING_CQ_TAIL");
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_state[ring] = ring_state_t'({$urandom, $urandom});
      ring_state[ring].resetting = 1'b0;
      ring_state[ring].busy = 1'b0;
    end
    check_all_rings("scheduler state");

    // SIZE clamps and WEIGHT 0
    $display("phase: %s", "SIZE clamps and WEIGHT 0");
    axil_write(ring_address(3, 4), 32'h0000_0000);
    model_ring[3][4] = 32'h0100_0002;
    model_resize(3);
    axil_write(ring_address(4, 4), 32'h0000_000f);
    model_ring[4][4] = 32'h0100_000c;
    model_resize(4);
    axil_write(ring_address(3, 7), 32'h0000_0fff);
    model_ring[3][7] = 32'h3;
    check_all_rings("clamps");

    // A smaller ring keeps its tail and queue head inside it
    axil_write(ring_address(4, 7), 32'h0000_0abc);
    axil_write(ring_address(4, 9), 32'h0000_0123);
    axil_write(ring_address(4, 4), 32'h0100_0004);
    model_ring[4][4] = 32'h0100_0004;
    model_ring[4][7] = 32'h0000_000c;
    model_ring[4][9] = 32'h0000_0003;
    check_all_rings("size change");

    // Partial strobes change nothing
    $display("phase: %s", "Partial strobes change nothing");
    for (int trial = 0; trial < 40; trial++) begin
      logic [3:0] strobe;
      int ring;
      int word;
      strobe = 4'($urandom % 15);
      ring   = $urandom % NumRings;
      word   = $urandom % 11;
      axil_write(ring_address(ring, word), $urandom, strobe);
      axil_write(context_address(ring, word % 4), $urandom, strobe);
      axil_write(16'h010, 32'h1, strobe);
      axil_write(16'h01c, 32'hffff, strobe);
    end
    check_globals("partial strobes");
    check_all_rings("partial strobes");
    check_all_contexts("partial strobes");
    check(zeroize_count == 0, "partial strobe issues no key command");

    // Read-only registers and unmapped addresses
    $display("phase: %s", "Read-only registers and unmapped addresses");
    for (int trial = 0; trial < 60; trial++) begin
      logic [15:0] address;
      address = unmapped_address();
      axil_write(address, $urandom);
      expect_read(address, 32'h0, "unmapped");
      axil_write(16'h000 + 16'(4 * ($urandom % 3)), $urandom);
      axil_write(16'h014, $urandom);
      axil_write(ring_address($urandom % NumRings, 6 + 2 * ($urandom % 3)), $urandom);
      axil_write(16'h100 + 16'(4 * ($urandom % NumSlots)), $urandom);
      expect_read(address | 16'h3, 32'h0, "unmapped, low address bits");
    end
    check_globals("read-only");
    check_all_rings("read-only");

    // CTRL and interrupt enable
    $display("phase: %s", "CTRL and interrupt enable");
    axil_write(16'h010, 32'hffff_ffff);
    model_ctrl = 32'h1;
    axil_write(16'h01c, 32'hffff_ffff);
    model_irq_enable = 32'h0000_ffff;
    check_globals("enables");
    check(fetch_enable, "fetch enable follows CTRL");

    // Interrupt status, W1C, mask and irq_o
    $display("phase: %s", "Interrupt status, W1C, mask and irq_o");
    @(negedge clk);
    ring_irq = 16'h8421;
    @(negedge clk);
    ring_irq = '0;
    repeat (2) @(posedge clk);
    expect_read(16'h018, 32'h8421, "IRQ_STATUS set");
    check(irq, "irq with enabled status");
    axil_write(16'h01c, 32'h0000_0002);
    model_irq_enable = 32'h2;
    repeat (2) @(posedge clk);
    check(!irq, "irq masked");
    axil_write(16'h018, 32'h0000_0021);
    expect_read(16'h018, 32'h8400, "IRQ_STATUS after W1C");
    axil_write(16'h01c, 32'h0000_8000);
    model_irq_enable = 32'h8000;
    repeat (2) @(posedge clk);
    check(irq, "irq unmasked");
    // A completion in the clearing cycle keeps the bit
    $display("phase: %s", "A completion in the clearing cycle keeps the bit");
    fork
      axil_write(16'h018, 32'h0000_8400);
      begin
        @(negedge clk);
        ring_irq = 16'h8000;
        repeat (12) @(negedge clk);
        ring_irq = '0;
      end
    join
    expect_read(16'h018, 32'h8000, "set wins over clear");
    axil_write(16'h018, 32'h0000_ffff);
    repeat (2) @(posedge clk);
    expect_read(16'h018, 32'h0, "IRQ_STATUS cleared");
    check(!irq, "irq low when cleared");

    // Error capture holds the first event until re-armed
    $display("phase: %s", "Error capture holds the first event until re-armed");
    @(negedge clk);
    err_valid = 1'b1;
    err = '{
        status: StatusBounds,
        ring: 4'd5,
        ring_error: 1'b0,
        index: 12'h123,
        addr: 40'h12_3456_7890
    };
    @(negedge clk);
    err = '{status: StatusBusError, ring: 4'd6, ring_error: 1'b1, index: 12'h7, addr: 40'h0};
    @(negedge clk);
    err_valid = 1'b0;
    expect_read(16'h020, 32'h8123_0504, "ERR_INFO first capture");
    expect_read(16'h024, 32'h3456_7890, "ERR_ADDR_LO");
    expect_read(16'h028, 32'h0000_0012, "ERR_ADDR_HI");
    axil_write(16'h020, 32'h7fff_ffff);
    expect_read(16'h020, 32'h8123_0504, "ERR_INFO kept without VALID write");
    axil_write(16'h020, 32'h8000_0000);
    expect_read(16'h020, 32'h0, "ERR_INFO cleared");
    expect_read(16'h024, 32'h0, "ERR_ADDR_LO cleared");
    @(negedge clk);
    err_valid = 1'b1;
    @(negedge clk);
    err_valid = 1'b0;
    expect_read(16'h020, 32'h8007_1605, "ERR_INFO re-armed capture");
    axil_write(16'h020, 32'h8000_0000);

    // Key commands
    $display("phase: %s", "Key commands");
    zeroize_count = 0;
    axil_write(16'h030, 32'h0000_0701);
    repeat (2) @(posedge clk);
    check(zeroize_count == 1 && !zeroize_last.all && zeroize_last.slot == 5'd7, "zeroize one slot");
    axil_write(16'h030, 32'h0000_1f02);
    repeat (2) @(posedge clk);
    check(zeroize_count == 2 && zeroize_last.all, "zeroize all");
    axil_write(16'h030, 32'h0000_0300);
    axil_write(16'h030, 32'h0000_0303);
    repeat (2) @(posedge clk);
    check(zeroize_count == 2, "commands 0 and 3 do nothing");
    expect_read(16'h030, 32'h0, "KEY_CMD reads 0");

    // Ring control, abort and configuration lock
    $display("phase: %s", "Ring control, abort and configuration lock");
    ring_state = '0;
    axil_write(ring_address(2, 5), 32'h1);
    model_ring[2][5] = 32'h1;
    value = $urandom;
    axil_write(ring_address(2, 0), value);
    axil_write(ring_address(2, 4), value);
    check_all_rings("config locked while enabled");
    axil_write(ring_address(2, 5), 32'h3);
    model_ring[2][5] = 32'h0;
    repeat (2) @(posedge clk);
    check(abort_seen == 16'h0004, "abort pulse");
    ring_state[2].busy = 1'b1;
    axil_write(ring_address(2, 4), value);
    check_all_rings("config locked while busy");
    ring_state[2].busy = 1'b0;
    ring_state[2].aborting = 1'b1;
    axil_write(ring_address(2, 5), 32'h1);
    check_all_rings("control ignored while aborting");
    ring_state[2].aborting = 1'b0;
    ring_state[7].error = 1'b1;
    abort_seen = '0;
    axil_write(ring_address(7, 5), 32'h1);
    model_ring[7][5] = 32'h1;
    axil_write(ring_address(7, 5), 32'h3);
    repeat (2) @(posedge clk);
    check(abort_seen == '0, "no abort in the error state");
    check_all_rings("abort in error state keeps ENABLE");

    // Ring reset
    $display("phase: %s", "Ring reset");
    axil_write(ring_address(7, 5), 32'h5);
    model_ring[7][5] = '0;
    repeat (2) @(posedge clk);
    check(reset_seen == 16'h0080, "reset pulse");
    check(!ring_cfg[7].enable, "RESET with ENABLE leaves the ring disabled");
    ring_state[7].resetting = 1'b1;
    axil_write(ring_address(7, 7), 32'h1);
    axil_write(ring_address(7, 9), 32'h1);
    check_all_rings("writes ignored while resetting");
    @(negedge clk);
    ring_irq[7] = 1'b1;
    @(negedge clk);
    ring_irq[7] = 1'b0;
    // The scheduler shows RESETTING through its done cycle
    ring_reset_done[7] = 1'b1;
    ring_state[7] = '0;
    ring_state[7].resetting = 1'b1;
    @(negedge clk);
    ring_reset_done[7] = 1'b0;
    ring_state[7] = '0;
    model_ring[7][5] = '0;
    model_ring[7][7] = '0;
    model_ring[7][9] = '0;
    check_all_rings("after ring reset");
    expect_read(16'h018, 32'h0, "ring reset clears its interrupt");

    // A ring reset is answered only after a cycle, from the one in which the scheduler sees it,
    // with no completion record pending. Other writes are answered as usual.
    $display("phase: %s", "Ring reset answered after the pending completion record");
    for (int trial = 0; trial < 4; trial++) begin
      int unsigned pending_cycles;
      int unsigned answer_cycles;
      pending_cycles = 1 + $urandom % 12;
      answer_cycles  = 0;
      write_pending  = 1'b1;
      fork
        axil_write(ring_address(3, 5), 32'h4);
        begin
          while (!ring_reset[3]) begin
            @(negedge clk);
            check(!bvalid, "no response before the reset reaches the scheduler");
          end
          repeat (pending_cycles) begin
            check(!bvalid, "no ring reset response while a record is pending");
            @(negedge clk);
          end
          write_pending = 1'b0;
          while (!bvalid && answer_cycles < 10) begin
            @(negedge clk);
            answer_cycles++;
          end
          check(answer_cycles == 1, $sformatf(
                "ring reset answered %0d cycles after the record", answer_cycles));
        end
      join
      model_ring[3][5] = '0;
      write_pending = 1'b1;
      value = $urandom;
      axil_write(ring_address(3, 7), value);
      model_ring[3][7] = ring_store(3, 7, value);
      write_pending = 1'b0;
      check_all_rings("ring reset answered after the pending record");
    end

    // STATUS inputs
    $display("phase: %s", "STATUS inputs");
    key_sweep  = 1'b0;
    ent_fail   = 1'b1;
    sched_idle = 1'b0;
    core_busy  = 4'b1010;
    check_globals("status inputs");

    // Long back-pressure on responses
    $display("phase: %s", "Long back-pressure on responses");
    max_wait = 40;
    for (int trial = 0; trial < 20; trial++) begin
      value = $urandom;
      axil_write(context_address(9, 0), value);
      model_context[9][0] = value & 32'hffff_ffc0;
      expect_read(context_address(9, 0), model_context[9][0], "under back-pressure");
    end
    max_wait = 4;

    // Second write address while the first write waits for its data
    $display("phase: %s", "Second write address offered while the first write waits for its data");
    for (int trial = 0; trial < 8; trial++) begin
      logic [31:0] first_value;
      logic [31:0] second_value;
      first_value  = $urandom;
      second_value = $urandom;
      @(negedge clk);
      fork
        begin
          awvalid = 1'b1;
          awaddr  = context_address(10, 0);
          while (!awready) @(negedge clk);
          @(negedge clk);
          awaddr = context_address(11, 0);
          while (!awready) @(negedge clk);
          @(negedge clk);
          awvalid = 1'b0;
          awaddr  = $urandom;
        end
        begin
          repeat (3 + trial) @(negedge clk);
          wvalid = 1'b1;
          wdata  = first_value;
          wstrb  = 4'hf;
          while (!wready) @(negedge clk);
          @(negedge clk);
          wdata = second_value;
          while (!wready) @(negedge clk);
          @(negedge clk);
          wvalid = 1'b0;
          wdata  = $urandom;
        end
        begin
          bready = 1'b1;
          repeat (2) begin
            while (!bvalid) @(negedge clk);
            @(negedge clk);
          end
          bready = 1'b0;
        end
      join
      model_context[10][0] = first_value & 32'hffff_ffc0;
      model_context[11][0] = second_value & 32'hffff_ffc0;
      expect_read(context_address(10, 0), model_context[10][0], "first of two overlapped writes");
      expect_read(context_address(11, 0), model_context[11][0], "second of two overlapped writes");
    end

    // Reset in mid-traffic, then an access in the first cycle after it
    $display("phase: %s", "Reset in mid-traffic, then an access in the first cycle after it");
    fork
      axil_write(ring_address(1, 0), 32'hffff_ffff);
      begin
        repeat (2) @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    ring_state = '0;
    do_reset(3);
    awvalid = 1'b1;
    awaddr  = 16'h01c;
    wvalid  = 1'b1;
    wdata   = 32'h0000_0001;
    wstrb   = 4'hf;
    bready  = 1'b1;
    #1 check(awready && wready, "write taken in the first cycle after release");
    forever begin
      @(negedge clk);
      if (awready && wready) break;
    end
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    forever begin
      if (bvalid) break;
      @(negedge clk);
    end
    @(negedge clk);
    bready = 1'b0;
    model_irq_enable = 32'h1;
    model_ctrl = 32'h0;
    check_globals("first write after reset");
    check_all_rings("after mid-traffic reset");
    check_all_contexts("after mid-traffic reset");

    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

  initial begin
    #2ms;
    $display("FAIL timeout");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
