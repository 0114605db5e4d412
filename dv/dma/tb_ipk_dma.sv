// ipk_dma testbench: AXI memory model with random latency, error injection and resets
module tb_ipk_dma;
  import ipk_pkg::*;

  localparam int unsigned Contexts = IpkCfg.num_contexts;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned TimeoutCycles = 200000;

  // Error lines inside the windows of contexts 2 and 3
  localparam logic [5:0] SlverrLine = 6'h2a;
  localparam logic [5:0] DecerrLine = 6'h15;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Deterministic generator
  longint unsigned rng_state = 64'h1234_5678_9abc_def1;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(next_random() % longint'(range));
  endfunction

  function automatic bit chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  function automatic logic [63:0] mix(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // Check counters
  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // DUT
  dma_window_t [Contexts-1:0] windows;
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

  logic awvalid;
  logic awready;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [63:0] wdata;
  logic [7:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [3:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [3:0] arid;
  logic [39:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [3:0] rid;
  logic [63:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  ipk_dma u_dut (
      .clk_i          (clk),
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
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awcache  (awcache),
      .m_axi_awprot   (awprot),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_bid      (bid),
      .m_axi_bresp    (bresp),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arcache  (arcache),
      .m_axi_arprot   (arprot),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .m_axi_rid      (rid),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast)
  );

  // Windows
  longint unsigned window_size[Contexts];

  initial begin
    for (int c = 0; c < Contexts; c++) begin
      windows[c].base  = 40'(64'(c + 1) << 28);
      window_size[c]   = 64'h1_0000 + longint'(c) * 64'h1240;
      windows[c].limit = 40'(longint'(windows[c].base) + window_size[c]);
    end
    // Context 14 reaches the highest limit, context 15 is empty
    windows[14].base  = 40'hff_ffff_0000;
    windows[14].limit = 40'hff_ffff_ffc0;
    window_size[14]   = 64'hffc0;
    windows[15].base  = 40'h00_0000_1000;
    windows[15].limit = 40'h00_0000_1000;
    window_size[15]   = 0;
  end

  function automatic bit in_any_error_context(longint unsigned addr);
    for (int c = 2; c <= 3; c++) begin
      if (addr >= longint'(windows[c].base) && addr < longint'(windows[c].limit)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [1:0] response_for(longint unsigned addr);
    if (!in_any_error_context(addr)) return 2'b00;
    if (addr[11:6] == SlverrLine) return 2'b10;
    if (addr[11:6] == DecerrLine) return 2'b11;
    return 2'b00;
  endfunction

  // Independent command model
  function automatic bit command_in_window(dma_cmd_t cmd);
    longint unsigned first = longint'(cmd.addr);
    longint unsigned after = first + 8 * longint'(cmd.words);
    if (cmd.words == 0 || cmd.words > 128 || first % 8 != 0) return 1'b0;
    return first >= longint'(windows[cmd.context_id].base) &&
        after <= longint'(windows[cmd.context_id].limit);
  endfunction

  typedef struct {
    longint unsigned addr;
    int unsigned beats;
  } burst_t;

  function automatic void split(dma_cmd_t cmd, ref burst_t bursts[$]);
    longint unsigned addr = longint'(cmd.addr);
    int unsigned remaining = int'(cmd.words);
    while (remaining > 0) begin
      int unsigned beats = remaining;
      int unsigned page_room = int'((4096 - addr % 4096) / 8);
      if (beats > 16) beats = 16;
      if (beats > page_room) beats = page_room;
      bursts.push_back('{addr: addr, beats: beats});
      addr += 8 * longint'(beats);
      remaining -= beats;
    end
  endfunction

  // Memory model state
  logic [63:0] memory[longint unsigned];

  function automatic logic [63:0] memory_word(longint unsigned addr);
    if (memory.exists(addr)) return memory[addr];
    return mix(64'(addr));
  endfunction

  // Expectations
  typedef struct {
    dma_cmd_t cmd;
    bit bounds;
    bit error;
    longint unsigned error_addr;
    int unsigned cut;
    int unsigned beat;
  } read_expect_t;

  typedef struct {
    dma_cmd_t cmd;
    bit bounds;
    bit error;
    longint unsigned error_addr;
    int unsigned serial;
  } write_expect_t;

  burst_t expected_ar[$];
  burst_t expected_aw[$];
  read_expect_t expected_reads[$];
  write_expect_t expected_writes[$];
  dma_cmd_t read_queue[$];
  dma_cmd_t write_queue[$];
  int unsigned write_serial_queue[$];
  int unsigned write_data_words[$];
  int unsigned write_data_serials[$];
  int unsigned last_writer[longint unsigned];
  int unsigned write_serial = 1;

  function automatic logic [63:0] write_word(int unsigned serial, int unsigned index);
    return mix({32'(serial), 32'(index)} ^ 64'h5555_0000_aaaa_0000);
  endfunction

  // Traffic knobs
  int unsigned cmd_valid_percent = 60;
  int unsigned rd_ready_percent = 70;
  int unsigned wr_valid_percent = 70;
  int unsigned rsp_ready_percent = 70;
  int unsigned arready_percent = 60;
  int unsigned awready_percent = 60;
  int unsigned wready_percent = 70;
  int unsigned rvalid_percent = 70;
  int unsigned bvalid_percent = 70;
  int unsigned latency_min = 2;
  bit r_in_order = 1'b0;
  int unsigned latency_span = 30;

  // Words of the next command issued before its window shrinks
  int unsigned cut_words = 0;

  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Read command driver
  // With present_in_reset set, a queued command is raised at the last reset edge
  bit present_in_reset = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (!present_in_reset) begin
        rd_cmd_valid <= 1'b0;
      end else if (!rd_cmd_valid && read_queue.size() > 0) begin
        rd_cmd <= read_queue.pop_front();
        rd_cmd_valid <= 1'b1;
      end
    end else begin
      if (rd_cmd_valid && rd_cmd_ready) begin
        automatic burst_t bursts[$];
        automatic read_expect_t entry;
        entry.cmd = rd_cmd;
        entry.bounds = !command_in_window(rd_cmd);
        entry.error = 1'b0;
        entry.error_addr = longint'(rd_cmd.addr);
        entry.cut = cut_words;
        entry.beat = 0;
        if (!entry.bounds) begin
          split(rd_cmd, bursts);
          foreach (bursts[i]) begin
            if (cut_words == 0 || bursts[i].addr < longint'(rd_cmd.addr) + 8 * 64'(cut_words)) begin
              expected_ar.push_back(bursts[i]);
            end else if (bursts[i].addr == longint'(rd_cmd.addr) + 8 * 64'(cut_words)) begin
              entry.error_addr = bursts[i].addr;
            end
            for (int b = 0; b < bursts[i].beats; b++) begin
              if (!entry.error && response_for(bursts[i].addr + 8 * b) != 2'b00) begin
                entry.error = 1'b1;
                entry.error_addr = bursts[i].addr;
              end
            end
          end
        end
        expected_reads.push_back(entry);
      end
      if (!rd_cmd_valid || rd_cmd_ready) begin
        rd_cmd_valid <= 1'b0;
        if (read_queue.size() > 0 && chance(cmd_valid_percent)) begin
          rd_cmd <= read_queue.pop_front();
          rd_cmd_valid <= 1'b1;
        end
      end
    end
  end

  // Read data checker
  int unsigned reads_done = 0;
  longint unsigned rd_beat_cycles[$];
  longint unsigned r_beat_cycles[$];

  always @(posedge clk) begin
    if (rst_n && rvalid && rready) r_beat_cycles.push_back(cycle);
  end

  // Longest wait of the n-th word delivered behind the n-th beat taken from R. With R in order
  // and the client always ready, the documented three-cycle path gives 3 for every word.
  function automatic longint unsigned delivery_lag();
    longint unsigned lag = 0;
    if (r_beat_cycles.size() != rd_beat_cycles.size()) return 64'hffff;
    foreach (rd_beat_cycles[i]) begin
      if (rd_beat_cycles[i] - r_beat_cycles[i] > lag) lag = rd_beat_cycles[i] - r_beat_cycles[i];
    end
    return lag;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_data_ready <= 1'b0;
    end else begin
      if (rd_data_valid && rd_data_ready) begin
        rd_beat_cycles.push_back(cycle);
        if (expected_reads.size() == 0) begin
          check(1'b0, "read beat with no command outstanding");
        end else begin
          automatic read_expect_t entry = expected_reads[0];
          automatic bit cut_beat = entry.cut != 0 && entry.beat == entry.cut;
          automatic
          bit
          final_beat = entry.bounds || cut_beat ||
              (entry.cut == 0 && entry.beat == int'(entry.cmd.words) - 1);
          check(rd_data.tag == entry.cmd.tag, $sformatf(
                "read tag %0d, expected %0d", rd_data.tag, entry.cmd.tag));
          check(rd_data.last == final_beat, "read last flag");
          check(rd_data.bounds == (entry.bounds || cut_beat), $sformatf(
                "read bounds flag for addr %h words %0d ctx %0d",
                entry.cmd.addr,
                entry.cmd.words,
                entry.cmd.context_id
                ));
          if (rd_data.error) begin
            check(longint'(rd_data.error_addr) == entry.error_addr, $sformatf(
                  "read error address %h, expected %h", rd_data.error_addr, entry.error_addr));
          end
          if (entry.bounds || cut_beat) begin
            check(rd_data.error && rd_data.data == '0, "bounds beat carries error and no data");
          end else if (!rd_data.error) begin
            automatic longint unsigned addr = longint'(entry.cmd.addr) + 8 * longint'(entry.beat);
            check(rd_data.data == memory_word(addr), $sformatf("read data at %h", addr));
          end else begin
            check(entry.error, $sformatf("read error flag on clean command at %h", entry.cmd.addr));
          end
          if (final_beat) begin
            check(rd_data.error == (entry.error || entry.bounds || cut_beat),
                  "read error flag on last beat");
            void'(expected_reads.pop_front());
            reads_done++;
          end else begin
            expected_reads[0].beat++;
          end
        end
      end
      rd_data_ready <= chance(rd_ready_percent);
    end
  end

  // Write command and data driver
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!present_in_reset) begin
        wr_cmd_valid <= 1'b0;
      end else if (!wr_cmd_valid && write_queue.size() > 0) begin
        automatic dma_cmd_t cmd = write_queue.pop_front();
        wr_cmd <= cmd;
        wr_cmd_valid <= 1'b1;
        write_serial_queue.push_back(write_serial);
        write_data_words.push_back(int'(cmd.words));
        write_data_serials.push_back(write_serial);
        write_serial++;
      end
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) begin
        automatic burst_t bursts[$];
        automatic write_expect_t entry;
        entry.cmd = wr_cmd;
        entry.bounds = !command_in_window(wr_cmd) || cut_words != 0;
        entry.error = 1'b0;
        entry.error_addr = longint'(wr_cmd.addr);
        entry.serial = write_serial_queue.pop_front();
        if (cut_words != 0) begin
          split(wr_cmd, bursts);
          foreach (bursts[i]) begin
            if (bursts[i].addr < longint'(wr_cmd.addr) + 8 * 64'(cut_words)) begin
              expected_aw.push_back(bursts[i]);
            end else if (bursts[i].addr == longint'(wr_cmd.addr) + 8 * 64'(cut_words)) begin
              entry.error_addr = bursts[i].addr;
            end
          end
        end else if (!entry.bounds) begin
          split(wr_cmd, bursts);
          foreach (bursts[i]) begin
            automatic bit burst_error = 1'b0;
            expected_aw.push_back(bursts[i]);
            for (int b = 0; b < bursts[i].beats; b++) begin
              if (response_for(bursts[i].addr + 8 * b) != 2'b00) burst_error = 1'b1;
            end
            if (burst_error && !entry.error) entry.error_addr = bursts[i].addr;
            entry.error |= burst_error;
          end
          for (int i = 0; i < wr_cmd.words; i++) begin
            last_writer[longint'(wr_cmd.addr)+8*i] = entry.serial;
          end
        end
        expected_writes.push_back(entry);
      end
      if (!wr_cmd_valid || wr_cmd_ready) begin
        wr_cmd_valid <= 1'b0;
        if (write_queue.size() > 0 && chance(cmd_valid_percent)) begin
          automatic dma_cmd_t cmd = write_queue.pop_front();
          wr_cmd <= cmd;
          wr_cmd_valid <= 1'b1;
          write_serial_queue.push_back(write_serial);
          write_data_words.push_back(int'(cmd.words));
          write_data_serials.push_back(write_serial);
          write_serial++;
        end
      end
    end
  end

  int unsigned data_index = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_data_valid <= 1'b0;
      data_index = 0;
    end else begin
      if (wr_data_valid && wr_data_ready) begin
        data_index++;
        if (data_index == write_data_words[0]) begin
          void'(write_data_words.pop_front());
          void'(write_data_serials.pop_front());
          data_index = 0;
        end
      end
      if (!wr_data_valid || wr_data_ready) begin
        wr_data_valid <= 1'b0;
        // A zero-word command carries no data
        while (write_data_words.size() > 0 && write_data_words[0] == 0) begin
          void'(write_data_words.pop_front());
          void'(write_data_serials.pop_front());
        end
        if (write_data_words.size() > 0 && chance(wr_valid_percent)) begin
          wr_data_valid <= 1'b1;
          wr_data.data  <= write_word(write_data_serials[0], data_index);
          wr_data.last  <= data_index == write_data_words[0] - 1;
        end
      end
    end
  end

  // Write completion checker
  int unsigned writes_done = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_rsp_ready <= 1'b0;
    end else begin
      if (wr_rsp_valid && wr_rsp_ready) begin
        if (expected_writes.size() == 0) begin
          check(1'b0, "write completion with no command outstanding");
        end else begin
          automatic write_expect_t entry = expected_writes.pop_front();
          check(wr_rsp.tag == entry.cmd.tag, "write completion tag");
          check(wr_rsp.bounds == entry.bounds, $sformatf(
                "write bounds flag for %h words %0d", entry.cmd.addr, entry.cmd.words));
          check(wr_rsp.error == (entry.error || entry.bounds), $sformatf(
                "write error flag for %h words %0d", entry.cmd.addr, entry.cmd.words));
          if (wr_rsp.error) begin
            check(longint'(wr_rsp.error_addr) == entry.error_addr, $sformatf(
                  "write error address %h, expected %h", wr_rsp.error_addr, entry.error_addr));
          end
          if (!entry.bounds && !entry.error) begin
            automatic bit all_match = 1'b1;
            for (int i = 0; i < entry.cmd.words; i++) begin
              automatic longint unsigned addr = longint'(entry.cmd.addr) + 8 * i;
              if (last_writer[addr] == entry.serial && memory_word(
                      addr
                  ) != write_word(
                      entry.serial, i
                  )) begin
                all_match = 1'b0;
              end
            end
            check(all_match, $sformatf("memory after write at %h", entry.cmd.addr));
          end
          writes_done++;
        end
      end
      wr_rsp_ready <= chance(rsp_ready_percent);
    end
  end

  // AXI read side of the memory model
  typedef struct {
    int unsigned id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned sent;
    longint unsigned due;
  } read_burst_t;

  read_burst_t read_bursts[$];
  int unsigned outstanding_reads = 0;
  int unsigned max_outstanding_reads = 0;
  longint unsigned first_ar_cycle = 0;
  longint unsigned first_r_cycle = 0;
  longint unsigned ar_cycles[$];
  int r_pick;

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      read_bursts.delete();
      outstanding_reads = 0;
    end else begin
      if (arvalid && arready) begin
        check(arsize == 3'd3 && arburst == 2'b01, "AR size and burst type");
        check(arid < 4'(MaxOutstanding), "AR ID in range");
        check({1'b0, araddr[11:0]} + (13'(arlen) + 1) * 8 <= 13'h1000, "AR crosses 4 KiB");
        check(arlen < 8'd16, "AR burst length");
        if (expected_ar.size() == 0) begin
          check(1'b0, $sformatf("unexpected AR at %h", araddr));
        end else begin
          automatic burst_t burst = expected_ar.pop_front();
          check(longint'(araddr) == burst.addr && int'(arlen) + 1 == burst.beats, $sformatf(
                "AR %h len %0d, expected %h len %0d", araddr, arlen, burst.addr, burst.beats - 1));
        end
        foreach (read_bursts[i]) begin
          check(read_bursts[i].id != int'(arid), "AR reuses an outstanding ID");
        end
        read_bursts.push_back('{id: int'(arid), addr: 64'(araddr), beats: int'(arlen) + 1,
                              sent: 0, due: cycle + 64'(latency_min + pick(latency_span))});
        outstanding_reads++;
        ar_cycles.push_back(cycle);
        if (outstanding_reads > max_outstanding_reads) max_outstanding_reads = outstanding_reads;
        check(outstanding_reads <= MaxOutstanding, "more than eight reads outstanding");
      end
      arready <= chance(arready_percent);

      if (rvalid && rready) begin
        read_bursts[r_pick].sent++;
        if (first_r_cycle == 0) first_r_cycle = cycle;
        if (rlast) begin
          read_bursts.delete(r_pick);
          outstanding_reads--;
        end
      end
      if (!rvalid || rready) begin
        automatic int eligible[$];
        rvalid <= 1'b0;
        foreach (read_bursts[i]) begin
          if (read_bursts[i].due <= cycle) eligible.push_back(i);
        end
        if (eligible.size() > 0 && chance(rvalid_percent)) begin
          automatic int choice = r_in_order ? eligible[0] : eligible[pick(eligible.size())];
          automatic read_burst_t burst = read_bursts[choice];
          automatic longint unsigned addr = burst.addr + 8 * longint'(burst.sent);
          r_pick = choice;
          rvalid <= 1'b1;
          rid <= 4'(burst.id);
          rresp <= response_for(addr);
          rdata <= response_for(addr) == 2'b00 ? memory_word(addr) : 64'hdead_beef_dead_beef;
          rlast <= burst.sent == burst.beats - 1;
        end
      end
    end
  end

  // AXI write side of the memory model
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
  } write_burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0] strb;
    logic last;
  } write_beat_t;

  typedef struct {
    logic [1:0] resp;
    longint unsigned due;
  } write_response_t;

  write_burst_t write_bursts[$];
  write_beat_t write_beats[$];
  write_response_t write_responses[$];
  bit w_in_burst = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      write_bursts.delete();
      write_beats.delete();
      write_responses.delete();
      w_in_burst = 1'b0;
    end else begin
      if (awvalid && awready) begin
        check(awsize == 3'd3 && awburst == 2'b01, "AW size and burst type");
        check({1'b0, awaddr[11:0]} + (13'(awlen) + 1) * 8 <= 13'h1000, "AW crosses 4 KiB");
        if (expected_aw.size() == 0) begin
          check(1'b0, $sformatf("unexpected AW at %h", awaddr));
        end else begin
          automatic burst_t burst = expected_aw.pop_front();
          check(longint'(awaddr) == burst.addr && int'(awlen) + 1 == burst.beats, $sformatf(
                "AW %h len %0d, expected %h len %0d", awaddr, awlen, burst.addr, burst.beats - 1));
        end
        write_bursts.push_back('{addr: 64'(awaddr), beats: int'(awlen) + 1});
      end
      awready <= chance(awready_percent);

      // Once a burst has started on W, WVALID stays high until its last beat
      if (w_in_burst) check(wvalid, "WVALID held inside a burst");
      if (wvalid && wready) begin
        write_beats.push_back('{data: wdata, strb: wstrb, last: wlast});
        w_in_burst = !wlast;
      end
      wready <= chance(wready_percent);

      // Retire a burst once its address and all its beats are in
      if (write_bursts.size() > 0 && write_beats.size() >= write_bursts[0].beats) begin
        automatic write_burst_t burst = write_bursts.pop_front();
        automatic logic [1:0] resp = 2'b00;
        for (int b = 0; b < burst.beats; b++) begin
          automatic write_beat_t beat = write_beats.pop_front();
          automatic longint unsigned addr = burst.addr + 8 * b;
          check(beat.strb == 8'hff, "write strobes");
          check(beat.last == (b == burst.beats - 1), "wlast position");
          if (response_for(addr) != 2'b00) begin
            resp = response_for(addr);
          end else begin
            memory[addr] = beat.data;
          end
        end
        write_responses.push_back('{resp: resp, due: cycle + 64'(latency_min + pick(latency_span))
                                  });
      end

      if (bvalid && bready) begin
        void'(write_responses.pop_front());
      end
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (write_responses.size() > 0) begin
          if (write_responses[0].due <= cycle && chance(bvalid_percent)) begin
            bvalid <= 1'b1;
            bid <= 4'd0;
            bresp <= write_responses[0].resp;
          end
        end
      end
    end
  end

  // Every handshake signal stays low while the unit is in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      check(
          !arvalid && !awvalid && !wvalid && !rready && !bready && !rd_cmd_ready &&
            !wr_cmd_ready && !wr_data_ready && !rd_data_valid && !wr_rsp_valid,
          "outputs quiet during reset");
    end
  end

  // Stimulus
  function automatic dma_cmd_t random_command(bit write);
    dma_cmd_t cmd;
    int unsigned context_id = pick(Contexts);
    longint unsigned size = window_size[context_id];
    longint unsigned half = size / 2;
    longint unsigned base = longint'(windows[context_id].base);
    longint unsigned offset;
    int unsigned words = 1 + pick(128);
    if (chance(20)) words = 1 + pick(16);
    cmd.words = DmaWordsBits'(words);
    cmd.context_id = context_id_t'(context_id);
    cmd.tag = 4'(pick(16));
    if (size == 0 || chance(8)) begin
      // Near or past an edge of the window
      // Reads only ever touch the lower half, so their expected data never changes
      case (pick(
          3
      ))
        0: begin
          int unsigned words_before = pick(3) + (write ? 1 : 0);
          offset = -8 * 64'(words_before);
        end
        1: offset = size - 8 * 64'(words) + (write ? 8 * 64'(pick(3)) - 8 : 8 * 64'(1 + pick(3)));
        default: offset = size + (longint'(pick(32'h4_0000)) & ~64'h7);
      endcase
    end else begin
      longint unsigned room = half - 8 * longint'(words);
      offset = (longint'(pick(int'(room / 8) + 1)) * 8) + (write ? half : 0);
      if (chance(25)) begin
        // Start a few words before a page boundary
        longint unsigned page_start = (offset & ~64'hfff) + 64'h1000 - 8 * 64'(1 + pick(20));
        if (page_start >= (write ? half : 0) && page_start + 8 * words <= (write ? size : half)) begin
          offset = page_start;
        end
      end
    end
    cmd.addr = 40'(base + offset);
    if (chance(2)) cmd.addr[2:0] = 3'(1 + pick(7));
    return cmd;
  endfunction

  task automatic wait_idle(string phase);
    longint unsigned start = cycle;
    while ((read_queue.size() > 0 || write_queue.size() > 0 || expected_reads.size() > 0 ||
            expected_writes.size() > 0 || rd_cmd_valid || wr_cmd_valid) &&
           cycle - start < 64'(TimeoutCycles)) begin
      @(posedge clk);
    end
    check(read_queue.size() == 0 && expected_reads.size() == 0, {phase, ": every read finished"});
    check(write_queue.size() == 0 && expected_writes.size() == 0, {phase, ": every write finished"
          });
    check(expected_ar.size() == 0 && expected_aw.size() == 0, {phase, ": every burst issued"});
    $display("%s: done at cycle %0d, %0d failed so far", phase, cycle, failed);
  endtask

  // Once the bus has been quiet long enough to scrub all eight rows, no word that was read
  // remains in the read buffer, its read register or the output queue
  task automatic check_scrubbed(string phase);
    int unsigned dirty_words;
    repeat (8 * 16 + 8) @(posedge clk);
    dirty_words = 0;
    for (int row = 0; row < 8 * 16 + 1; row++) begin
      dirty_words += int'(u_dut.u_rd.u_buffer.storage[row] != '0);
    end
    check(dirty_words == 0, $sformatf(
          "%s: %0d read buffer words left after the scrub", phase, dirty_words));
    check(u_dut.u_rd.u_buffer.read_data_o == '0, {phase, ": read buffer register cleared"});
    for (int entry = 0; entry < 4; entry++) begin
      check(u_dut.u_rd.out_entry[entry].data == '0, $sformatf(
            "%s: output entry %0d cleared after it was taken", phase, entry));
    end
  endtask

  task automatic wait_for_valid(bit write);
    longint unsigned start = cycle;
    while (!(write ? awvalid : arvalid) && cycle - start < 1000) @(posedge clk);
    check(write ? awvalid : arvalid, "address presented");
  endtask

  task automatic clear_expectations();
    read_queue.delete();
    write_queue.delete();
    expected_ar.delete();
    expected_aw.delete();
    expected_reads.delete();
    expected_writes.delete();
    write_serial_queue.delete();
    write_data_words.delete();
    write_data_serials.delete();
    last_writer.delete();
  endtask

  function automatic dma_cmd_t make_command(int unsigned context_id, longint unsigned offset,
                                            int unsigned words, int unsigned tag);
    dma_cmd_t cmd;
    cmd.addr = 40'(longint'(windows[context_id].base) + offset);
    cmd.words = DmaWordsBits'(words);
    cmd.context_id = context_id_t'(context_id);
    cmd.tag = 4'(tag);
    return cmd;
  endfunction

  // Summary after the simulator's own finish message
  final $display("%0d passed, %0d failed", passed, failed);

  initial begin
    int unsigned before_reads;
    int unsigned before_writes;
    int unsigned reset_cycle;

    rd_cmd = '0;
    wr_cmd = '0;
    wr_data = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    bid = '0;
    bresp = '0;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Directed window edges, each against the independent window model
    read_queue.push_back(make_command(1, 0, 8, 1));
    read_queue.push_back(make_command(1, window_size[1] - 8 * 128, 128, 2));
    read_queue.push_back(make_command(1, window_size[1] - 8 * 127, 128, 3));
    read_queue.push_back(make_command(1, -8, 2, 4));
    read_queue.push_back(make_command(1, 0, 0, 5));
    read_queue.push_back(make_command(1, 0, 129, 6));
    read_queue.push_back(make_command(15, 0, 1, 7));
    read_queue.push_back(make_command(14, 64'hff80, 8, 8));
    read_queue.push_back(make_command(14, 64'hff80, 9, 9));
    read_queue.push_back(make_command(14, 64'hfff8, 2, 12));
    read_queue.push_back(make_command(1, window_size[1], 1, 13));
    read_queue.push_back(make_command(1, 4, 2, 10));
    write_queue.push_back(make_command(8, window_size[8] - 8 * 16, 16, 1));
    write_queue.push_back(make_command(8, window_size[8] - 8 * 15, 16, 2));
    write_queue.push_back(make_command(14, 64'hfff0, 4, 3));
    write_queue.push_back(make_command(15, 0, 3, 4));
    write_queue.push_back(make_command(1, window_size[1] / 2, 0, 5));
    wait_idle("window edges");
    check_scrubbed("window edges");

    // Bus errors on the first beat and on the last beat only
    read_queue.push_back(make_command(2, 64'h540, 8, 1));
    read_queue.push_back(make_command(2, 64'h540 - 8 * 7, 8, 2));
    read_queue.push_back(make_command(3, 64'ha80 - 8 * 20, 21, 3));
    write_queue.push_back(make_command(2, 64'ha540, 4, 1));
    write_queue.push_back(make_command(2, 64'ha540 - 8 * 3, 4, 2));
    write_queue.push_back(make_command(3, 64'haa80 - 8 * 20, 21, 3));
    wait_idle("errors on edge beats");

    // Eight outstanding reads and back-to-back addresses
    arready_percent = 100;
    rvalid_percent = 100;
    latency_min = 80;
    latency_span = 1;
    max_outstanding_reads = 0;
    first_r_cycle = 0;
    ar_cycles.delete();
    for (int i = 0; i < 10; i++) read_queue.push_back(make_command(4, 64'h100 * i, 2, i));
    cmd_valid_percent = 100;
    wait_idle("short reads");
    check(max_outstanding_reads == MaxOutstanding, $sformatf(
          "short reads reach eight outstanding (%0d)", max_outstanding_reads));
    check(ar_cycles.size() == 10 && ar_cycles[7] < first_r_cycle,
          "eighth address issued before the first beat returns");
    max_outstanding_reads = 0;
    ar_cycles.delete();
    rd_ready_percent = 100;
    r_in_order = 1'b1;
    repeat (2) @(posedge clk);
    rd_beat_cycles.delete();
    r_beat_cycles.delete();
    read_queue.push_back(make_command(5, 64'h2000, 128, 3));
    wait_idle("one long read");
    check(max_outstanding_reads == MaxOutstanding, "long read reaches eight outstanding");
    check(ar_cycles.size() == 8 && ar_cycles[7] - ar_cycles[0] == 7,
          "long read issues eight bursts back to back");
    check(rd_beat_cycles.size() == 128 && delivery_lag() <= 3, $sformatf(
          "long read delivers each word 3 cycles after its beat (%0d words, lag %0d)",
          rd_beat_cycles.size(),
          delivery_lag()
          ));
    check_scrubbed("one long read");

    // Back-to-back long reads keep the R channel busy, so rows are given up to new bursts
    // unscrubbed, and the data rate must not drop
    latency_min  = 2;
    latency_span = 1;
    rd_beat_cycles.delete();
    r_beat_cycles.delete();
    for (int i = 0; i < 4; i++)
    read_queue.push_back(make_command(5, 64'h4000 + 64'h400 * i, 128, i));
    wait_idle("long reads back to back");
    check(rd_beat_cycles.size() == 512 && delivery_lag() <= 3, $sformatf(
          "back-to-back long reads deliver each word 3 cycles after its beat (%0d words, lag %0d)",
          rd_beat_cycles.size(),
          delivery_lag()
          ));
    $display("long reads back to back: %0d words delivered in %0d cycles, R busy in %0d of them",
             rd_beat_cycles.size(), rd_beat_cycles[$] - rd_beat_cycles[0] + 1,
             r_beat_cycles.size());
    check_scrubbed("long reads back to back");
    rd_ready_percent = 70;
    r_in_order = 1'b0;

    // A window that shrinks under a running command stops it at the next burst
    arready_percent = 0;
    awready_percent = 0;
    latency_min = 2;
    latency_span = 10;
    cut_words = 16;
    read_queue.push_back(make_command(7, 64'h0, 128, 5));
    wait_for_valid(1'b0);
    repeat (5) @(posedge clk);
    windows[7].limit = windows[7].base + 40'h200;
    repeat (2) @(posedge clk);
    arready_percent = 100;
    wait_idle("read under a shrinking window");
    windows[7].limit = 40'(longint'(windows[7].base) + window_size[7]);
    write_queue.push_back(make_command(7, 64'h0, 128, 6));
    wait_for_valid(1'b1);
    repeat (5) @(posedge clk);
    windows[7].limit = windows[7].base + 40'h100;
    repeat (2) @(posedge clk);
    awready_percent = 100;
    wait_idle("write under a shrinking window");
    cut_words = 0;
    windows[7].limit = 40'(longint'(windows[7].base) + window_size[7]);

    // Random traffic with back-pressure and error injection
    cmd_valid_percent = 60;
    arready_percent = 60;
    rvalid_percent = 70;
    latency_min = 2;
    latency_span = 30;
    for (int i = 0; i < 400; i++) begin
      read_queue.push_back(random_command(1'b0));
      write_queue.push_back(random_command(1'b1));
    end
    wait_idle("random traffic");
    check_scrubbed("random traffic");
    $display("random traffic: %0d reads, %0d writes, max %0d reads outstanding", reads_done,
             writes_done, max_outstanding_reads);

    // Reset in the middle of traffic
    for (int i = 0; i < 200; i++) begin
      read_queue.push_back(random_command(1'b0));
      write_queue.push_back(random_command(1'b1));
    end
    before_reads  = reads_done;
    before_writes = writes_done;
    reset_cycle   = 300 + pick(200);
    repeat (reset_cycle) @(posedge clk);
    check(reads_done > before_reads && expected_reads.size() > 0, "reset lands mid-traffic");
    #2;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    clear_expectations();

    // First-cycle commands after reset: valid is raised at the last reset edge
    read_queue.push_back(make_command(6, 64'h40, 20, 11));
    write_queue.push_back(make_command(6, 64'h8000, 20, 12));
    present_in_reset = 1'b1;
    @(posedge clk);
    @(negedge clk);
    present_in_reset = 1'b0;
    rst_n = 1'b1;
    check(rd_cmd_valid && wr_cmd_valid, "commands presented in the first cycle after reset");
    for (int i = 0; i < 150; i++) begin
      read_queue.push_back(random_command(1'b0));
      write_queue.push_back(random_command(1'b1));
    end
    wait_idle("after reset");
    check_scrubbed("after reset");

    $display("%0d reads, %0d writes checked", reads_done, writes_done);
    $finish;
  end

endmodule
