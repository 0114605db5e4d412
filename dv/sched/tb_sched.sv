// Scheduler testbench: memory, bus manager, key store and four cores are models here
module tb_sched;
  import ipk_pkg::*;

  localparam ipk_cfg_t Cfg = IpkCfg;
  localparam int unsigned NumRings = Cfg.num_rings;
  localparam int unsigned NumCores = Cfg.num_cores;
  localparam int unsigned NumContexts = Cfg.num_contexts;
  localparam int unsigned NumSlots = Cfg.num_key_slots;
  localparam int unsigned BankWords = 128;

  logic clk;
  logic rst_n;

  logic fetch_enable;
  ring_cfg_t [NumRings-1:0] ring_cfg;
  logic [NumRings-1:0] ring_abort;
  logic [NumRings-1:0] ring_reset;
  ring_state_t [NumRings-1:0] ring_state;
  logic [NumRings-1:0] ring_irq;
  logic [NumRings-1:0] ring_reset_done;
  logic err_valid;
  err_capture_t err;
  logic idle;
  logic write_pending;
  logic [NumCores-1:0] core_busy;
  dma_window_t [NumContexts-1:0] windows;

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
  logic [NumCores-1:0] busy;

  key_meta_t [NumSlots-1:0] key_meta;
  logic key_sweep;
  logic key_zeroize_valid;
  key_zeroize_t key_zeroize;
  logic key_reserve_valid;
  logic key_reserve_ready;
  key_reserve_t key_reserve;
  logic key_grant_valid;
  logic key_grant_denied;
  key_generation_t key_grant_generation;

  ipk_sched dut (
      .clk_i                 (clk),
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
      .idle_o                (idle),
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
      .busy_i                (busy),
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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 30) $display("FAIL %0t %s", $time, what);
    end
  endtask

  // Memory, one 64-bit word per address >> 3
  word_t memory[logic [36:0]];
  logic read_error[logic [36:0]];
  logic write_error[logic [36:0]];

  function automatic word_t mem_read(axi_addr_t addr);
    if (memory.exists(addr[39:3])) return memory[addr[39:3]];
    return '0;
  endfunction

`ifdef IPK_SCHED_REAL_UNITS
  // Real bus manager in front of an AXI memory with random gaps and error injection
  int unsigned ready_percent;
  dma_cmd_t read_log[$];
  dma_cmd_t write_log[$];

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [63:0] m_axi_wdata;
  logic [7:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_rid;
  logic [63:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;

  ipk_dma u_dma (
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
      .m_axi_awvalid  (m_axi_awvalid),
      .m_axi_awready  (m_axi_awready),
      .m_axi_awid     (m_axi_awid),
      .m_axi_awaddr   (m_axi_awaddr),
      .m_axi_awlen    (m_axi_awlen),
      .m_axi_awsize   (m_axi_awsize),
      .m_axi_awburst  (m_axi_awburst),
      .m_axi_awcache  (m_axi_awcache),
      .m_axi_awprot   (m_axi_awprot),
      .m_axi_wvalid   (m_axi_wvalid),
      .m_axi_wready   (m_axi_wready),
      .m_axi_wdata    (m_axi_wdata),
      .m_axi_wstrb    (m_axi_wstrb),
      .m_axi_wlast    (m_axi_wlast),
      .m_axi_bvalid   (m_axi_bvalid),
      .m_axi_bready   (m_axi_bready),
      .m_axi_bid      (m_axi_bid),
      .m_axi_bresp    (m_axi_bresp),
      .m_axi_arvalid  (m_axi_arvalid),
      .m_axi_arready  (m_axi_arready),
      .m_axi_arid     (m_axi_arid),
      .m_axi_araddr   (m_axi_araddr),
      .m_axi_arlen    (m_axi_arlen),
      .m_axi_arsize   (m_axi_arsize),
      .m_axi_arburst  (m_axi_arburst),
      .m_axi_arcache  (m_axi_arcache),
      .m_axi_arprot   (m_axi_arprot),
      .m_axi_rvalid   (m_axi_rvalid),
      .m_axi_rready   (m_axi_rready),
      .m_axi_rid      (m_axi_rid),
      .m_axi_rdata    (m_axi_rdata),
      .m_axi_rresp    (m_axi_rresp),
      .m_axi_rlast    (m_axi_rlast)
  );

  typedef struct {
    logic [3:0] id;
    axi_addr_t  addr;
    int         beats;
  } burst_t;

  burst_t ar_queue[$];
  burst_t aw_queue[$];
  logic [3:0] b_id_queue[$];
  logic b_error_queue[$];
  int unsigned r_beat;
  int unsigned w_beat;
  logic w_failed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_queue.delete();
      aw_queue.delete();
      b_id_queue.delete();
      b_error_queue.delete();
      r_beat   = 0;
      w_beat   = 0;
      w_failed = 1'b0;
      m_axi_rvalid <= 1'b0;
      m_axi_bvalid <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        check(m_axi_arsize == 3'd3 && m_axi_arburst == 2'b01, "read burst INCR of 8 bytes");
        ar_queue.push_back('{m_axi_arid, m_axi_araddr, int'(m_axi_arlen) + 1});
        read_log.push_back('{addr: m_axi_araddr, words: DmaWordsBits'(int'(m_axi_arlen) + 1),
                           context_id: '0, tag: '0});
      end
      if (m_axi_awvalid && m_axi_awready) begin
        check(m_axi_awsize == 3'd3 && m_axi_awburst == 2'b01, "write burst INCR of 8 bytes");
        aw_queue.push_back('{m_axi_awid, m_axi_awaddr, int'(m_axi_awlen) + 1});
        write_log.push_back('{addr: m_axi_awaddr, words: DmaWordsBits'(int'(m_axi_awlen) + 1),
                            context_id: '0, tag: '0});
      end

      // Read beats, bursts in order
      if (m_axi_rvalid && m_axi_rready) begin
        r_beat++;
        if (r_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          r_beat = 0;
        end
      end
      if (!m_axi_rvalid || m_axi_rready) begin
        if (ar_queue.size() != 0 && ($urandom % 100) < ready_percent) begin
          axi_addr_t addr;
          addr = ar_queue[0].addr + axi_addr_t'(8 * r_beat);
          m_axi_rvalid <= 1'b1;
          m_axi_rid <= ar_queue[0].id;
          m_axi_rdata <= mem_read(addr);
          m_axi_rresp <= read_error.exists(addr[39:3]) ? 2'b10 : 2'b00;
          m_axi_rlast <= r_beat + 1 == ar_queue[0].beats;
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end

      // Write beats
      if (m_axi_wvalid && m_axi_wready) begin
        axi_addr_t addr;
        addr = aw_queue[0].addr + axi_addr_t'(8 * w_beat);
        check(m_axi_wstrb == 8'hff, "full write strobes");
        if (write_error.exists(addr[39:3])) w_failed = 1'b1;
        else memory[addr[39:3]] = m_axi_wdata;
        w_beat++;
        check(m_axi_wlast == (w_beat == aw_queue[0].beats), "wlast on the last beat");
        if (w_beat == aw_queue[0].beats) begin
          b_id_queue.push_back(aw_queue[0].id);
          b_error_queue.push_back(w_failed);
          void'(aw_queue.pop_front());
          w_beat   = 0;
          w_failed = 1'b0;
        end
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        if (b_id_queue.size() != 0 && ($urandom % 100) < ready_percent) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid <= b_id_queue.pop_front();
          m_axi_bresp <= b_error_queue.pop_front() ? 2'b10 : 2'b00;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

  always @(negedge clk) begin
    m_axi_arready = ($urandom % 100) < ready_percent;
    m_axi_awready = ($urandom % 100) < ready_percent;
    m_axi_wready  = aw_queue.size() != 0 && ($urandom % 100) < ready_percent;
  end
`else
  // Bus manager model: commands complete in order, random gaps, error injection by address
  int unsigned ready_percent;
  dma_cmd_t read_queue[$];
  dma_cmd_t write_queue[$];
  dma_cmd_t read_log[$];
  dma_cmd_t write_log[$];
  logic write_rsp_pending[$];
  axi_addr_t write_rsp_addr[$];
  axi_addr_t write_failed_addr;
  int unsigned read_offset;
  int unsigned write_offset;
  logic write_failed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      write_rsp_pending.delete();
      write_rsp_addr.delete();
      read_offset  = 0;
      write_offset = 0;
      write_failed = 1'b0;
      rd_data_valid <= 1'b0;
      rd_data <= '0;
      wr_rsp_valid <= 1'b0;
      wr_rsp <= '0;
    end else begin
      if (rd_cmd_valid && rd_cmd_ready) begin
        read_queue.push_back(rd_cmd);
        read_log.push_back(rd_cmd);
      end
      if (wr_cmd_valid && wr_cmd_ready) begin
        write_queue.push_back(wr_cmd);
        write_log.push_back(wr_cmd);
      end

      // Read beats
      if (rd_data_valid && rd_data_ready) begin
        read_offset++;
        if (read_offset == int'(read_queue[0].words)) begin
          void'(read_queue.pop_front());
          read_offset = 0;
        end
      end
      if (!rd_data_valid || rd_data_ready) begin
        if (read_queue.size() != 0 && ($urandom % 100) < ready_percent) begin
          axi_addr_t addr;
          addr = read_queue[0].addr + axi_addr_t'(8 * read_offset);
          rd_data_valid <= 1'b1;
          rd_data.data <= mem_read(addr);
          rd_data.tag <= read_queue[0].tag;
          rd_data.last <= read_offset + 1 == int'(read_queue[0].words);
          rd_data.error <= read_error.exists(addr[39:3]);
          rd_data.bounds <= 1'b0;
          rd_data.error_addr <= addr;
        end else begin
          rd_data_valid <= 1'b0;
        end
      end

      // Write beats
      if (wr_data_valid && wr_data_ready) begin
        axi_addr_t addr;
        addr = write_queue[0].addr + axi_addr_t'(8 * write_offset);
        if (write_error.exists(addr[39:3]) && !write_failed) write_failed_addr = addr;
        if (write_error.exists(addr[39:3])) write_failed = 1'b1;
        else memory[addr[39:3]] = wr_data.data;
        write_offset++;
        check(wr_data.last == (write_offset == int'(write_queue[0].words)), "write last flag");
        if (wr_data.last) begin
          void'(write_queue.pop_front());
          write_rsp_pending.push_back(write_failed);
          write_rsp_addr.push_back(write_failed_addr);
          write_offset = 0;
          write_failed = 1'b0;
        end
      end
      if (!wr_rsp_valid || wr_rsp_ready) begin
        if (write_rsp_pending.size() != 0 && ($urandom % 100) < ready_percent) begin
          wr_rsp_valid <= 1'b1;
          wr_rsp.error <= write_rsp_pending.pop_front();
          wr_rsp.error_addr <= write_rsp_addr.pop_front();
          wr_rsp.tag <= '0;
          wr_rsp.bounds <= 1'b0;
        end else begin
          wr_rsp_valid <= 1'b0;
        end
      end
    end
  end

  always @(negedge clk) begin
    rd_cmd_ready  = ($urandom % 100) < ready_percent;
    wr_cmd_ready  = ($urandom % 100) < ready_percent;
    wr_data_ready = write_queue.size() != 0 && ($urandom % 100) < ready_percent;
  end
`endif

  // Reference ROM tables, read item by item from a separate curve ROM instance and laid out
  // in the memory format of a loaded curve
  curve_id_e ref_curve;
  curve_item_e ref_item;
  word_count_t ref_word;
  word_t ref_data;
  curve_mode_t ref_mode;
  word_t ref_header;
  logic ref_valid;
  word_t rom_table[6][$];
  word_count_t ref_words_p[6];
  word_count_t ref_words_n[6];
  int unsigned staged_checks;

  ipk_curve_rom u_reference_rom (
      .curve_i (ref_curve),
      .item_i  (ref_item),
      .word_i  (ref_word),
      .word_o  (ref_data),
      .mode_o  (ref_mode),
      .header_o(ref_header),
      .valid_o (ref_valid)
  );

  task automatic build_rom_tables();
    curve_item_e items[7] = '{
        CurveItemP,
        CurveItemA,
        CurveItemB,
        CurveItemGx,
        CurveItemGy,
        CurveItemN,
        CurveItemCofactor
    };
    for (int curve = 1; curve <= 5; curve++) begin
      ref_curve = curve_id_e'(curve);
      ref_item  = CurveItemP;
      ref_word  = '0;
      #1;
      rom_table[curve].delete();
      ref_words_p[curve] = ref_mode.words_p;
      ref_words_n[curve] = ref_mode.words_n;
      rom_table[curve].push_back(ref_header);
      for (int item = 0; item < 7; item++) begin
        int count;
        if (items[item] == CurveItemP && ref_mode.field_mode != FieldPrime) continue;
        count = (items[item] == CurveItemN) ? int'(ref_mode.words_n) :
            (items[item] == CurveItemCofactor) ? 1 : int'(ref_mode.words_p);
        for (int word = 0; word < count; word++) begin
          ref_item = items[item];
          ref_word = word_count_t'(word);
          #1;
          rom_table[curve].push_back(ref_data);
        end
      end
    end
  endtask

  // Loaded tables by their second word, job words and operand blocks by the first operand word
  word_t loaded_tables[word_t][$];
  stage_job_word_t job_words[word_t];
  word_t operand_blocks[word_t][$];
  int unsigned long_blocks;

  task automatic check_staged(int core, logic bank);
    stage_job_word_t  job_word;
    stage_size_word_t size_word;
    job_word  = bank_mem[core][bank][0];
    size_word = bank_mem[core][bank][1];
    if (job_word.curve != CurveLoaded) begin
      foreach (rom_table[job_word.curve][i]) begin
        check(bank_mem[core][bank][4+i] == rom_table[job_word.curve][i], $sformatf(
              "staged ROM table word %0d of curve %0d", i, job_word.curve));
      end
      check(
          size_word.words_p == ref_words_p[job_word.curve] &&
            size_word.words_n == ref_words_n[job_word.curve],
          "size word of a ROM curve");
    end else if (loaded_tables.exists(bank_mem[core][bank][5])) begin
      word_t table_words[$];
      table_words = loaded_tables[bank_mem[core][bank][5]];
      foreach (table_words[i]) begin
        check(bank_mem[core][bank][4+i] == table_words[i], $sformatf(
              "staged loaded table word %0d", i));
      end
      check(size_word.words_p == table_words[0][11:8] && size_word.words_n == table_words[0][15:12],
            "size word of a loaded curve");
    end else begin
      check(1'b0, "staged loaded table found in memory");
    end
    if (job_words.exists(bank_mem[core][bank][60])) begin
      check(job_word == job_words[bank_mem[core][bank][60]], "staged job word");
      check(int'(size_word.digest_words) == (int'(job_word.digest_bits) + 63) / 64,
            "staged digest word count");
    end
    if (operand_blocks.exists(bank_mem[core][bank][60])) begin
      word_t block[$];
      block = operand_blocks[bank_mem[core][bank][60]];
      foreach (block[i]) begin
        check(bank_mem[core][bank][60+i] == block[i], $sformatf(
              "staged operand word %0d of %0d", i, block.size()));
      end
      if (block.size() > 45) long_blocks++;
    end
    staged_checks++;
  endtask

  // Core model: two banks, a queue of one, random run time, result from the staged operands
  typedef enum int {
    BankFree,
    BankStaging,
    BankQueued,
    BankRunning,
    BankDone,
    BankClearing
  } bank_state_e;

  word_t bank_mem[NumCores][2][BankWords];
  bank_state_e bank_state[NumCores][2];
  int unsigned clear_left[NumCores][2];
  logic queued_valid[NumCores];
  logic queued_bank[NumCores];
  logic running_valid[NumCores];
  logic running_bank[NumCores];
  int unsigned run_left[NumCores];
  logic done_pending[NumCores];
  logic hold_done[NumCores];

`ifndef IPK_SCHED_REAL_UNITS
  // Key traffic is instantaneous in the key store model
  function automatic logic key_idle(int core);
    return 1'b1;
  endfunction
`endif
  core_done_t done_data[NumCores];
  int unsigned max_run;
  int unsigned min_run;
  int unsigned dispatch_count;
  int unsigned start_gap_max;
  int unsigned idle_since[NumCores];

  // Status a core reports, by the first operand word of the job
  status_e core_status[word_t];

  function automatic word_t result_word(word_t operand_xor, int index, job_op_e op);
    return operand_xor ^ (word_t'(index + 1) * 64'h9e37_79b9_7f4a_7c15) ^ word_t'(op);
  endfunction

  function automatic int result_count(job_op_e op, int wp, int wn);
    case (op)
      OpEcdsaSign: return 2 * wn;
      OpEcdh: return wp;
      OpKeyGen, OpKeyLoad, OpPointMul: return 2 * wp;
      default: return 0;
    endcase
  endfunction

  function automatic int operand_count(job_op_e op, int wp, int wn, int wd, logic in_slot);
    case (op)
      OpEcdsaSign: return in_slot ? wd : wd + wn;
      OpEcdsaVerify: return wd + 2 * wn + 2 * wp;
      OpEcdh: return in_slot ? 2 * wp : 2 * wp + wn;
      OpKeyLoad: return wn;
      OpPointMul: return 2 * wp + wn;
      OpEddsaVerify: return 2 * wn + 4 * wp;
      default: return 0;
    endcase
  endfunction

  task automatic finish_job(int core, logic bank, status_e status);
    stage_job_word_t job_word;
    stage_size_word_t size_word;
    int words;
    int operands;
    word_t operand_xor;
    job_word = bank_mem[core][bank][0];
    size_word = bank_mem[core][bank][1];
    operands = operand_count(
        job_word.op,
        int'(size_word.words_p),
        int'(size_word.words_n),
        int'(size_word.digest_words),
        job_word.flags[0]
    );
    operand_xor = '0;
    for (int i = 0; i < operands; i++) operand_xor ^= bank_mem[core][bank][60+i];
    if (status == StatusOk && operands != 0 && core_status.exists(bank_mem[core][bank][60])) begin
      status = core_status[bank_mem[core][bank][60]];
    end
    words = (status == StatusOk) ?
        result_count(job_word.op, int'(size_word.words_p), int'(size_word.words_n)) : 0;
    for (int i = 0; i < words; i++) begin
      bank_mem[core][bank][105+i] = result_word(operand_xor, i, job_word.op);
    end
`ifdef IPK_SCHED_REAL_UNITS
    // A reader fails if any of its slot reads was refused or stale
    if (key_read_fail[core] && status == StatusOk) begin
      status = StatusKeyPolicy;
      words  = 0;
    end
    // A writer stores its key and commits it before it reports done. A failed one leaves the
    // slot pending for the scheduler's wipe.
    if ((job_word.op == OpKeyGen || job_word.op == OpKeyLoad) && status == StatusOk) begin
      for (int word = 0; word < KeyWords; word++) begin
        key_todo[core].push_back(key_request(KeyWrite, job_word, size_word, word));
      end
      key_todo[core].push_back(key_request(KeyCommit, job_word, size_word, 0));
    end
    bank_state[core][bank] = BankDone;
    hold_done[core] = 1'b1;
    done_data[core] = '{bank: bank, status: status, result_words: result_words_t'(words)};
`else
    if ((job_word.op == OpKeyGen || job_word.op == OpKeyLoad) && status == StatusOk &&
        key_meta[job_word.slot].pending) begin
      key_meta[job_word.slot].pending <= 1'b0;
      key_meta[job_word.slot].valid <= 1'b1;
      key_meta[job_word.slot].generation <= key_meta[job_word.slot].generation + 1'b1;
    end
    bank_state[core][bank] = BankDone;
    done_pending[core] = 1'b1;
    done_data[core] = '{bank: bank, status: status, result_words: result_words_t'(words)};
`endif
  endtask

`ifdef IPK_SCHED_REAL_UNITS
  // Slot traffic of each core model
  key_req_t key_todo[NumCores][$];
  int unsigned key_reads_out[NumCores];
  key_op_e key_sent[NumCores][$];
  int unsigned key_write_denied = 0;
  logic key_read_fail[NumCores];

  function automatic key_req_t key_request(key_op_e op, stage_job_word_t job_word,
                                           stage_size_word_t size_word, int word);
    key_req_t request;
    request = '0;
    request.op = op;
    request.slot = job_word.slot;
    request.word = word_count_t'(word);
    request.context_id = job_word.context_id;
    request.curve = job_word.curve;
    request.usage = (job_word.op == OpEcdh) ? 2'b10 : 2'b01;
    request.generation = size_word.key_generation;
    request.data = {$urandom, $urandom};
    return request;
  endfunction

  function automatic logic key_idle(int core);
    return key_todo[core].size() == 0 && key_reads_out[core] == 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        key_todo[core].delete();
        key_sent[core].delete();
        key_reads_out[core] = 0;
        key_read_fail[core] = 1'b0;
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (key_req_valid[core] && key_req_ready[core]) begin
          key_sent[core].push_back(key_todo[core].pop_front().op);
          key_reads_out[core]++;
        end
        // Every request gets one answer, two cycles later
        if (key_rsp_valid[core]) begin
          key_op_e op;
          op = key_sent[core].pop_front();
          key_reads_out[core]--;
          if (op == KeyRead && (key_rsp[core].denied || key_rsp[core].stale)) begin
            key_read_fail[core] = 1'b1;
          end
          if (op == KeyWrite || op == KeyCommit) key_write_denied += int'(key_rsp[core].denied);
        end
      end
    end
  end

  always @(negedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      key_req_valid[core] = key_todo[core].size() != 0;
      key_req[core] = key_todo[core].size() != 0 ? key_todo[core][0] : '0;
    end
  end
`endif

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        for (int bank = 0; bank < 2; bank++) begin
          bank_state[core][bank] = BankClearing;
          clear_left[core][bank] = 3 + $urandom % 10;
        end
        queued_valid[core] = 1'b0;
        running_valid[core] = 1'b0;
        done_pending[core] = 1'b0;
        hold_done[core] = 1'b0;
        idle_since[core] = 0;
        stage_rd_data_valid[core] <= 1'b0;
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (stage_wr_valid[core] && stage_wr_ready[core]) begin
          check(bank_state[core][stage_wr[core].bank] inside {BankFree, BankStaging},
                "stage write only to a free or staging bank");
          bank_mem[core][stage_wr[core].bank][stage_wr[core].addr] = stage_wr[core].data;
          bank_state[core][stage_wr[core].bank] = BankStaging;
        end

        stage_rd_data_valid[core] <= stage_rd_valid[core] && stage_rd_ready[core];
        if (stage_rd_valid[core] && stage_rd_ready[core]) begin
          check(bank_state[core][stage_rd[core].bank] == BankDone, "result read of a done bank");
          stage_rd_data[core] <= '{data: bank_mem[core][stage_rd[core].bank][stage_rd[core].addr]};
        end

        if (dispatch_valid[core] && dispatch_ready[core]) begin
          check(bank_state[core][dispatch[core].bank] == BankStaging, "dispatch of a staged bank");
          queued_valid[core] = 1'b1;
          queued_bank[core] = dispatch[core].bank;
          bank_state[core][dispatch[core].bank] = BankQueued;
          dispatch_count++;
          check_staged(core, dispatch[core].bank);
        end

        if (kill_valid[core] && kill_ready[core]) begin
          logic bank;
          bank = kill[core].bank;
          if (bank_state[core][bank] == BankQueued || bank_state[core][bank] == BankRunning) begin
            if (queued_valid[core] && queued_bank[core] == bank) queued_valid[core] = 1'b0;
            if (running_valid[core] && running_bank[core] == bank) running_valid[core] = 1'b0;
            check(!done_pending[core], "kill with a done already waiting");
            bank_state[core][bank] = BankDone;
            done_pending[core] = 1'b1;
            done_data[core] = '{bank: bank, status: kill[core].status, result_words: '0};
          end
        end

        if (done_valid[core] && done_ready[core]) begin
          done_pending[core] = 1'b0;
        end

        if (hold_done[core] && key_idle(core)) begin
          hold_done[core] = 1'b0;
          done_pending[core] = 1'b1;
        end
        if (running_valid[core] && !done_pending[core] && !hold_done[core]) begin
          if (run_left[core] == 0 && key_idle(core)) begin
            running_valid[core] = 1'b0;
            finish_job(core, running_bank[core], StatusOk);
          end else begin
            run_left[core]--;
          end
        end

        // A queued job starts right after the previous done has been transferred
        if (!running_valid[core] && !done_pending[core] && !hold_done[core] && queued_valid[core])
        begin
          if (idle_since[core] > start_gap_max) start_gap_max = idle_since[core];
          running_valid[core] = 1'b1;
          running_bank[core] = queued_bank[core];
          queued_valid[core] = 1'b0;
          bank_state[core][running_bank[core]] = BankRunning;
`ifdef IPK_SCHED_REAL_UNITS
          begin
            stage_job_word_t job_word;
            job_word = bank_mem[core][running_bank[core]][0];
            key_read_fail[core] = 1'b0;
            if ((job_word.op == OpEcdsaSign || job_word.op == OpEcdh) && job_word.flags[0]) begin
              for (int word = 0; word < KeyWords; word++) begin
                key_todo[core].push_back(
                    key_request(KeyRead, job_word, bank_mem[core][running_bank[core]][1], word));
              end
            end
          end
`endif
          run_left[core] = min_run + $urandom % max_run;
        end
        if (running_valid[core] || !queued_valid[core]) idle_since[core] = 0;
        else idle_since[core]++;

        if (release_valid[core] && release_ready[core]) begin
          check(bank_state[core][release_bank[core]] inside {BankDone, BankStaging},
                "release of a done or staging bank");
          bank_state[core][release_bank[core]] = BankClearing;
          clear_left[core][release_bank[core]] = 2 + $urandom % 20;
        end
        for (int bank = 0; bank < 2; bank++) begin
          if (bank_state[core][bank] == BankClearing) begin
            if (clear_left[core][bank] == 0) begin
              for (int i = 0; i < BankWords; i++) bank_mem[core][bank][i] = '0;
              bank_state[core][bank] = BankFree;
            end else begin
              clear_left[core][bank]--;
            end
          end
        end
      end
    end
  end

  // A stalled core refuses the dispatcher's size word of a staged bank, as a core busy with its
  // own bank traffic may
  logic size_stall[NumCores];
  int unsigned stage_ready_percent;

  always @(negedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      stage_wr_ready[core] = !(size_stall[core] && stage_wr[core].addr == StageSizeAddr &&
                               dut.entry_state_q[2*core+int'(stage_wr[core].bank)] == 3'd2) &&
          ($urandom % 100) < stage_ready_percent;
      stage_rd_ready[core] = ($urandom % 100) < 70;
      kill_ready[core] = !done_pending[core] && !hold_done[core] && ($urandom % 100) < 70;
      release_ready[core] = ($urandom % 100) < 70;
      dispatch_ready[core] = !queued_valid[core];
      busy[core] = running_valid[core];
      done_valid[core] = done_pending[core];
      done[core] = done_data[core];
      for (int bank = 0; bank < 2; bank++)
      bank_free[core][bank] = bank_state[core][bank] == BankFree;
    end
  end

`ifdef IPK_SCHED_REAL_UNITS
  // Real key store; the core model reads, writes, commits and wipes through its core ports
  logic [NumCores-1:0] key_req_valid;
  logic [NumCores-1:0] key_req_ready;
  key_req_t [NumCores-1:0] key_req;
  logic [NumCores-1:0] key_rsp_valid;
  key_rsp_t [NumCores-1:0] key_rsp;
  int unsigned sched_wipes;

  ipk_keys u_keys (
      .clk_i             (clk),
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

  always @(posedge clk) begin
    if (rst_n && key_reserve_valid && key_reserve_ready && key_reserve.wipe) sched_wipes++;
  end
`else
  // Key store model, with the writer that reserved each slot
  logic writer_live[NumSlots];
  int unsigned writer_core[NumSlots];
  int unsigned sched_wipes;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_grant_valid <= 1'b0;
      for (int slot = 0; slot < NumSlots; slot++) writer_live[slot] = 1'b0;
    end else begin
      key_grant_valid <= 1'b0;
      if (key_reserve_valid && key_reserve_ready && key_reserve.wipe) begin
        if (writer_live[key_reserve.slot] && writer_core[key_reserve.slot] == key_reserve.core) begin
          key_meta[key_reserve.slot] <= '{
              valid: 1'b0,
              pending: 1'b0,
              owner: '0,
              curve: CurveLoaded,
              usage: '0,
              generation: key_meta[key_reserve.slot].generation + 1'b1
          };
          writer_live[key_reserve.slot] = 1'b0;
          sched_wipes++;
        end
      end else if (key_reserve_valid && key_reserve_ready) begin
        key_meta_t meta;
        meta = key_meta[key_reserve.slot];
        key_grant_valid <= 1'b1;
        if ((meta.valid || meta.pending) && meta.owner != key_reserve.context_id) begin
          key_grant_denied <= 1'b1;
        end else begin
          key_grant_denied <= 1'b0;
          key_grant_generation <= meta.generation + 1'b1;
          key_meta[key_reserve.slot] <= '{
              valid: 1'b0,
              pending: 1'b1,
              owner: key_reserve.context_id,
              curve: key_reserve.curve,
              usage: key_reserve.usage,
              generation: meta.generation + 1'b1
          };
          writer_live[key_reserve.slot] = 1'b1;
          writer_core[key_reserve.slot] = key_reserve.core;
        end
      end
    end
  end

  // Held low to stand for a wipe or sweep in the key store
  logic reserve_stall;

  always @(negedge clk) key_reserve_ready = !reserve_stall && ($urandom % 100) < 60;
`endif

  // Interrupt pulses per ring
  int unsigned irq_count[NumRings];
  always @(posedge clk) begin
    if (rst_n) begin
      for (int ring = 0; ring < NumRings; ring++) if (ring_irq[ring]) irq_count[ring]++;
    end
  end

  // Error captures
  err_capture_t err_log[$];
  always @(posedge clk) if (rst_n && err_valid) err_log.push_back(err);

  // Software side: rings, descriptors and expected outcomes
  typedef struct {
    int          ring;
    int          index;
    logic [31:0] tag;
    status_e     status;
    int          result_words;
    axi_addr_t   result_addr;
    word_t       result_xor;
    job_op_e     op;
    logic        seen;
    logic        any_status;
    logic [7:0]  seen_status;
  } expect_t;

  expect_t expected[$];
  logic [31:0] next_tag;
  int checked_tail[NumRings];
  logic consume;

  // The register block clears ENABLE, TAIL and CQ_HEAD on the edge that ends the done pulse, so
  // the model keeps them through the done cycle and clears them at the next falling edge
  logic [NumRings-1:0] reset_done_seen;

  always @(negedge clk) begin
    for (int ring = 0; ring < NumRings; ring++) begin
      if (rst_n && reset_done_seen[ring]) begin
        ring_cfg[ring].enable = 1'b0;
        ring_cfg[ring].tail = '0;
        ring_cfg[ring].cq_head = '0;
        checked_tail[ring] = 0;
      end
      if (rst_n && ring_reset_done[ring]) begin
        check(ring_state[ring].resetting, $sformatf(
              "ring %0d shows RESETTING in the cycle its reset ends", ring));
      end
      reset_done_seen[ring] = rst_n && ring_reset_done[ring];
    end
  end

  // Grants and descriptor fetches of one watched ring
  int watch_ring = -1;
  int unsigned watch_grants;
  int unsigned watch_fetches;

  always @(posedge clk) begin
    if (rst_n && watch_ring >= 0) begin
      if (dut.grant_valid && dut.grant_ready && int'(dut.grant_ring) == watch_ring) watch_grants++;
      if (dut.front_fetch && int'(dut.front_ring) == watch_ring) watch_fetches++;
    end
  end

  always @(negedge clk) begin
    if (consume) begin
      for (int ring = 0; ring < NumRings; ring++) ring_cfg[ring].cq_head = ring_state[ring].cq_tail;
    end
  end

  function automatic axi_addr_t ring_base(int ring);
    return 40'h10_0000 + axi_addr_t'(ring) * 40'h1_0000;
  endfunction

  function automatic axi_addr_t queue_base(int ring);
    return ring_base(ring) + 40'h8000;
  endfunction

  function automatic axi_addr_t data_base(int context_id);
    return 40'h100_0000 + axi_addr_t'(context_id) * 40'h10_0000;
  endfunction

  task automatic setup_ring(int ring, int context_id, int ring_priority, int weight);
    ring_cfg[ring].ring_base = ring_base(ring);
    ring_cfg[ring].cq_base = queue_base(ring);
    ring_cfg[ring].size = 4'd5;
    ring_cfg[ring].context_id = context_id_t'(context_id);
    ring_cfg[ring].ring_priority = 2'(ring_priority);
    ring_cfg[ring].weight = 4'(weight);
    ring_cfg[ring].tail = '0;
    ring_cfg[ring].enable = 1'b1;
    checked_tail[ring] = 0;
  endtask

  task automatic open_window(int context_id);
    windows[context_id].base  = 40'h10_0000;
    windows[context_id].limit = data_base(context_id) + 40'h10_0000;
  endtask

  // One descriptor with its operand block, returning the expectation
  int unsigned operand_cursor[NumContexts];

  // A loaded table has the FIELD and the word count given, and the descriptor gets the extra
  // flag bits, a digest length and a result address where its operation takes none
  task automatic submit(
      input int ring, input job_op_e op, input curve_id_e curve, input logic in_slot = 1'b0,
      input int slot = 0, input status_e core_result = StatusOk, input status_e forced = StatusOk,
      input int bad_range = 0, input logic read_fail = 1'b0, input logic write_fail = 1'b0,
      input logic any_status = 1'b0, input int table_field = 0, input int table_words = 6,
      input logic [7:0] extra_flags = '0, input int extra_digest = 0,
      input logic extra_result = 1'b0);
    expect_t item;
    int context_id;
    int wp;
    int wn;
    int wd;
    int digest_bits;
    int operands;
    axi_addr_t operand_addr;
    axi_addr_t result_addr;
    axi_addr_t curve_addr;
    axi_addr_t desc_addr;
    word_t operand_xor;
    word_t words[8];
    logic loaded;

    context_id = ring_cfg[ring].context_id;
    loaded = curve == CurveLoaded && op != OpNop;
    wp = loaded ? table_words : (curve == CurveB283 ? 5 : 4);
    wn = loaded ? table_words : (curve == CurveB283 ? 5 : 4);
    digest_bits = (op == OpEcdsaSign || op == OpEcdsaVerify) ? 1 + $urandom % 576 : extra_digest;
    wd = (digest_bits + 63) / 64;
    operands = operand_count(op, wp, wn, wd, in_slot);

    operand_addr = data_base(context_id) + axi_addr_t'(operand_cursor[context_id]);
    operand_cursor[context_id] += 40'h800;
    curve_addr  = loaded ? operand_addr + 40'h200 : '0;
    result_addr = operand_addr + 40'h400;
    if (operands == 0) operand_addr = '0;
    if (result_count(op, wp, wn) == 0 && !extra_result) result_addr = '0;
    if (bad_range == 1) operand_addr = data_base(context_id) + 40'h10_0000 - 40'h8;
    if (bad_range == 2) result_addr = data_base(context_id) + 40'h10_0000 - 40'h10;

    operand_xor = '0;
    begin
      word_t block[$];
      for (int i = 0; i < operands; i++) begin
        word_t value;
        value = {$urandom, $urandom};
        memory[(operand_addr+axi_addr_t'(8*i))>>3] = value;
        operand_xor ^= value;
        block.push_back(value);
      end
      if (operands != 0) operand_blocks[block[0]] = block;
    end
    if (operands != 0 && core_result != StatusOk) core_status[mem_read(operand_addr)] = core_result;
    if (loaded) begin
      word_t table_words[$];
      // A binary header gets x^(64 wp - 1) + x + 1 so that only its FIELD can fail
      memory[curve_addr>>3] = {48'b0, 4'(wn), 4'(wp), 4'h0, 4'(table_field)};
      if (table_field == 1) memory[curve_addr>>3] |= {12'd1, 24'd0, 12'(64 * wp - 1), 16'd0};
      table_words.push_back(mem_read(curve_addr));
      for (int i = 1; i < 2 + (table_field == 1 ? 4 : 5) * wp + wn; i++) begin
        memory[(curve_addr+axi_addr_t'(8*i))>>3] = {$urandom, $urandom};
        table_words.push_back(mem_read(curve_addr + axi_addr_t'(8 * i)));
      end
      loaded_tables[table_words[1]] = table_words;
    end
    if (read_fail) read_error[operand_addr>>3] = 1'b1;
    if (write_fail) write_error[(result_addr>>3)+1] = 1'b1;

    words[0] = {
      16'b0,
      16'(digest_bits),
      3'b0,
      5'(slot),
      extra_flags[7:3],
      (op == OpKeyGen || op == OpKeyLoad) ? 2'b11 : extra_flags[2:1],
      in_slot | extra_flags[0],
      8'(curve),
      8'(op)
    };
    words[1] = {32'b0, next_tag};
    if (operands != 0) begin
      stage_job_word_t job_word;
      job_word = '0;
      job_word.op = op;
      job_word.curve = curve;
      job_word.flags = words[0][23:16];
      job_word.slot = key_slot_t'(slot);
      job_word.context_id = context_id_t'(context_id);
      job_word.digest_bits = 16'(digest_bits);
      job_words[mem_read(operand_addr)] = job_word;
    end
    words[2]  = operand_addr;
    words[3]  = result_addr;
    words[4]  = curve_addr;
    words[5]  = '0;
    words[6]  = '0;
    words[7]  = '0;
    desc_addr = ring_base(ring) + axi_addr_t'(64 * ring_cfg[ring].tail);
    for (int i = 0; i < 8; i++) memory[(desc_addr>>3)+i] = words[i];

    item.ring = ring;
    item.index = ring_cfg[ring].tail;
    item.tag = next_tag;
    item.op = op;
    item.result_addr = result_addr;
    item.result_xor = operand_xor;
    item.seen = 1'b0;
    item.seen_status = '0;
    item.any_status = any_status;
    item.status = forced != StatusOk ? forced : read_fail ? StatusBusError :
        write_fail ? StatusBusError : bad_range != 0 ? StatusBounds : core_result;
    item.result_words = item.status == StatusOk ? result_count(op, wp, wn) : 0;
    expected.push_back(item);
    next_tag = next_tag * 32'd1103515245 + 32'd12345;

    @(negedge clk);
    ring_cfg[ring].tail = (ring_cfg[ring].tail + 1) & 12'h1f;
  endtask

  // Every enabled ring that is not stopped has fetched up to its tail
  function automatic logic all_fetched();
    for (int ring = 0; ring < NumRings; ring++) begin
      if (fetch_enable && ring_cfg[ring].enable && !ring_state[ring].error &&
          ring_state[ring].head != ring_cfg[ring].tail) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(input int limit, input string what);
    int cycles;
    cycles = 0;
    do begin
      @(negedge clk);
      cycles++;
    end while (!(idle && dut.u_dispatch.held == 0 && all_fetched()) && cycles < limit);
    repeat (5) @(negedge clk);
    check(idle, {what, ": scheduler idle"});
    check(entries_in(0) == 2 * NumCores, $sformatf(
          "%s: every job-table entry empty (%0d)", what, entries_in(0)));
    if (!idle) begin
      $display("front %0d comp %0d held %b outstanding %x entries %x head0 %0d tail0 %0d",
               dut.u_front.state_q, dut.u_comp.state_q, dut.u_dispatch.held,
               dut.u_ring.outstanding_q, dut.entry_state_q, ring_state[0].head, ring_cfg[0].tail);
    end
  endtask

  // Walk new completion records and match them to the expectations
  task automatic check_records(input string what);
    for (int ring = 0; ring < NumRings; ring++) begin
      while (checked_tail[ring] != int'(ring_state[ring].cq_tail)) begin
        word_t record0;
        word_t record1;
        int index;
        int match;
        record0 = mem_read(queue_base(ring) + axi_addr_t'(16 * checked_tail[ring]));
        record1 = mem_read(queue_base(ring) + axi_addr_t'(16 * checked_tail[ring] + 8));
        index   = int'(record0[47:32]);
        match   = -1;
        foreach (expected[i]) begin
          if (expected[i].ring == ring && expected[i].index == index && !expected[i].seen)
            match = i;
        end
        check(match >= 0, $sformatf("%s: record on ring %0d index %0d expected", what, ring, index
              ));
        if (match >= 0) begin
          expect_t item;
          item = expected[match];
          expected[match].seen = 1'b1;
          expected[match].seen_status = record0[55:48];
          check(record0[31:0] == item.tag, $sformatf(
                "%s: tag of ring %0d index %0d", what, ring, index));
          if (!item.any_status) begin
            check(record0[55:48] == item.status, $sformatf(
                  "%s: status of ring %0d index %0d is %02x, expected %02x",
                  what,
                  ring,
                  index,
                  record0[55:48],
                  item.status
                  ));
            check(record1 == word_t'(item.result_words), $sformatf(
                  "%s: result words of ring %0d index %0d", what, ring, index));
          end
          if (record0[55:48] == StatusOk) begin
            for (int i = 0; i < item.result_words; i++) begin
              check(mem_read(item.result_addr + axi_addr_t'(8 * i)) == result_word(
                    item.result_xor, i, item.op), $sformatf(
                    "%s: result word %0d of ring %0d index %0d", what, i, ring, index));
            end
          end
        end
        checked_tail[ring] = (checked_tail[ring] + 1) % 32;
      end
    end
  endtask

  task automatic check_all_seen(input string what);
    foreach (expected[i]) begin
      check(expected[i].seen, $sformatf(
            "%s: ring %0d index %0d has a record", what, expected[i].ring, expected[i].index));
    end
    expected.delete();
  endtask

  // Front end in FrFinish with a claimed bank, so the job enters the table at the next edge
  task automatic wait_handoff(input int ring, input string what);
    int waited;
    waited = 0;
    while (!(dut.u_front.state_q == 4'd15 && dut.u_front.claimed_q &&
             int'(dut.u_front.job_q.ring) == ring) && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 4000, what);
  endtask

  // First cycle of a record command of the ring, the reset is driven into this cycle
  task automatic wait_record_start(input int ring);
    int waited;
    waited = 0;
    while (!(wr_cmd_valid && queue_ring(
        wr_cmd.addr
    ) == ring) && waited < 4000) begin
      @(negedge clk);
      waited++;
    end
    check(waited < 4000, $sformatf("record of ring %0d starts", ring));
  endtask

  function automatic int queue_writes(int ring);
    int count;
    count = 0;
    foreach (write_log[i]) begin
      if (write_log[i].addr >= queue_base(
              ring
          ) && write_log[i].addr < queue_base(
              ring
          ) + 40'h200) begin
        count++;
      end
    end
    return count;
  endfunction

  task automatic do_reset();
    rst_n = 1'b0;
    ring_abort = '0;
    ring_reset = '0;
    key_zeroize_valid = 1'b0;
    fetch_enable = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_cfg[ring] = '0;
      ring_cfg[ring].size = 4'd2;
      ring_cfg[ring].weight = 4'd1;
      checked_tail[ring] = 0;
      irq_count[ring] = 0;
    end
    read_log.delete();
    write_log.delete();
    err_log.delete();
    expected.delete();
    repeat (3) @(negedge clk);
    check(!rd_cmd_valid && !wr_cmd_valid && stage_wr_valid == '0 && dispatch_valid == '0,
          "no request in reset");
    rst_n = 1'b1;
  endtask

  function automatic logic read_touched(axi_addr_t addr);
    foreach (read_log[i]) begin
      if (addr >= read_log[i].addr && addr < read_log[i].addr + axi_addr_t'(8 * read_log[i].words)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Fetch order as seen from descriptor reads
  function automatic int fetched_ring(dma_cmd_t cmd);
    if (cmd.words != 8 || cmd.addr < 40'h10_0000 || cmd.addr >= 40'h20_0000) return -1;
    return int'((cmd.addr - 40'h10_0000) >> 16);
  endfunction

  // Slot rules seen at dispatch
  always @(posedge clk) begin
    if (rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        if (dispatch_valid[core] && dispatch_ready[core]) begin
          stage_job_word_t job_word;
          job_word = bank_mem[core][dispatch[core].bank][0];
          if ((job_word.op == OpEcdsaSign || job_word.op == OpEcdh) && job_word.flags[0]) begin
            check(
                key_meta[job_word.slot].valid && !key_meta[job_word.slot].pending &&
                  key_meta[job_word.slot].owner == job_word.context_id,
                "slot reader dispatched only on a valid slot of its own context");
          end
        end
      end
    end
  end

  // Writers of each slot from their dispatch until the completion writer retires their entry.
  // No reader of the slot may be dispatched meanwhile, whatever its ring or context.
  logic [2*NumCores-1:0] writer_open;
  key_slot_t writer_open_slot[2*NumCores];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writer_open = '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (dispatch_valid[core] && dispatch_ready[core]) begin
          stage_job_word_t job_word;
          job_word = bank_mem[core][dispatch[core].bank][0];
          if ((job_word.op == OpEcdsaSign || job_word.op == OpEcdh) && job_word.flags[0]) begin
            for (int entry = 0; entry < 2 * NumCores; entry++) begin
              check(!(writer_open[entry] && writer_open_slot[entry] == job_word.slot), $sformatf(
                    "reader of slot %0d dispatched before its writer's completion", job_word.slot));
            end
          end
        end
      end
      if (dut.comp_retire_entry_valid) writer_open[dut.comp_retire_entry] = 1'b0;
      for (int core = 0; core < NumCores; core++) begin
        if (dispatch_valid[core] && dispatch_ready[core]) begin
          stage_job_word_t job_word;
          job_word = bank_mem[core][dispatch[core].bank][0];
          if (job_word.op == OpKeyGen || job_word.op == OpKeyLoad) begin
            writer_open[2*core+int'(dispatch[core].bank)] = 1'b1;
            writer_open_slot[2*core+int'(dispatch[core].bank)] = job_word.slot;
          end
        end
      end
    end
  end

  // Cycle of each completion record, by tag
  int unsigned record_cycle[logic [31:0]];

  always @(posedge clk) begin
    if (rst_n && dut.comp_record_done) record_cycle[dut.u_comp.job_q.tag] = cycle_count;
  end

  // The register block answers a ring reset in the cycle after the first cycle, from the one in
  // which the reset reaches the scheduler, with no record pending. From that answer until the
  // ring reset ends, no record of the ring may reach the bus manager or, with the real one, have
  // its address on the bus.
  logic reset_waiting[NumRings];
  logic reset_answered[NumRings];
  int unsigned reset_answers;
  int record_ring;

  function automatic int queue_ring(axi_addr_t addr);
    for (int ring = 0; ring < NumRings; ring++) begin
      if (addr >= queue_base(ring) && addr < queue_base(ring) + 40'h200) return ring;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int ring = 0; ring < NumRings; ring++) begin
        reset_waiting[ring]  = 1'b0;
        reset_answered[ring] = 1'b0;
      end
      record_ring = -1;
    end else begin
      if (wr_cmd_valid && wr_cmd_ready) begin
        record_ring = queue_ring(wr_cmd.addr);
        if (record_ring >= 0) begin
          check(!reset_answered[record_ring], $sformatf(
                "record command of ring %0d after its reset was answered", record_ring));
        end
      end
      if (wr_data_valid && wr_data_ready && record_ring >= 0) begin
        check(!reset_answered[record_ring], $sformatf(
              "record beat of ring %0d after its reset was answered", record_ring));
      end
`ifdef IPK_SCHED_REAL_UNITS
      if (m_axi_awvalid && queue_ring(m_axi_awaddr) >= 0) begin
        check(!reset_answered[queue_ring(m_axi_awaddr)], $sformatf(
              "record address of ring %0d on the bus after its reset was answered",
              queue_ring(
                  m_axi_awaddr
              )
              ));
      end
`endif
      for (int ring = 0; ring < NumRings; ring++) begin
        if (ring_reset_done[ring]) begin
          reset_answered[ring] = 1'b0;
        end else if ((ring_reset[ring] || reset_waiting[ring]) && !write_pending) begin
          reset_waiting[ring]  = 1'b0;
          reset_answered[ring] = 1'b1;
          reset_answers++;
        end else if (ring_reset[ring]) begin
          reset_waiting[ring] = 1'b1;
        end
      end
    end
  end

  // Staging, dispatch and done times of the writer and readers of one slot
  typedef struct {
    logic        active;
    logic        writer;
    int unsigned staged;
    int unsigned dispatched;
    int unsigned done;
  } slot_job_t;

  int unsigned cycle_count;
  int stream_slot;
  slot_job_t slot_now[NumCores][2];
  slot_job_t slot_log[$];

  // Writers among the logged jobs of the slot, and the last of them
  function automatic int count_writers(output slot_job_t writer);
    int writers;
    writers = 0;
    writer  = '{default: 0};
    foreach (slot_log[i]) begin
      if (slot_log[i].writer) begin
        writer = slot_log[i];
        writers++;
      end
    end
    return writers;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle_count++;
      for (int core = 0; core < NumCores; core++) begin
        if (stage_wr_valid[core] && stage_wr_ready[core] && stage_wr[core].addr == StageJobAddr) begin
          stage_job_word_t job_word;
          job_word = stage_wr[core].data;
          if (int'(job_word.slot) == stream_slot && (job_word.op == OpKeyGen ||
              ((job_word.op == OpEcdsaSign || job_word.op == OpEcdh) && job_word.flags[0]))) begin
            slot_now[core][stage_wr[core].bank] = '{
                active: 1'b1,
                writer: job_word.op == OpKeyGen,
                staged: cycle_count,
                dispatched: 0,
                done: 0
            };
          end
        end
        if (dispatch_valid[core] && dispatch_ready[core] && slot_now[core][dispatch[core].bank].active)
        begin
          slot_now[core][dispatch[core].bank].dispatched = cycle_count;
        end
        if (done_valid[core] && done_ready[core] && slot_now[core][done[core].bank].active) begin
          slot_now[core][done[core].bank].done = cycle_count;
          slot_log.push_back(slot_now[core][done[core].bank]);
          slot_now[core][done[core].bank].active = 1'b0;
        end
      end
    end
  end

  // Cycles in which the slot of stream_slot stops being PENDING
  int unsigned pending_end[$];
  logic pending_seen;

  always @(posedge clk) begin
    if (rst_n && stream_slot >= 0) begin
      if (pending_seen && !key_meta[stream_slot].pending) pending_end.push_back(cycle_count);
      pending_seen = key_meta[stream_slot].pending;
    end
  end

  // Last cycle of a key sweep
  int unsigned sweep_end;
  logic sweep_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      if (sweep_seen && !key_sweep) sweep_end = cycle_count;
      sweep_seen = key_sweep;
    end
  end

`ifndef IPK_SCHED_REAL_UNITS
  // Key store model: a zeroize clears the slot and moves its generation on
  task automatic clear_slot(int slot);
    key_meta[slot] = '{
        default: '0,
        curve: CurveLoaded,
        generation: key_meta[slot].generation + 1'b1
    };
    writer_live[slot] = 1'b0;
  endtask
`endif

  // End of a zeroize phase: the one writer of the slot ran after the sweep and left its key
  task automatic check_writer_after_sweep(input string what, input int slot, input int round);
    slot_job_t writer;
    int writers;
    wait_idle(40000, what);
    check_records(what);
    check_all_seen(what);
    check(key_meta[slot].valid && key_meta[slot].owner == 4'd2, $sformatf(
          "round %0d: slot %0d holds the key of the writer", round, slot));
    writers = count_writers(writer);
    check(writers == 1 && sweep_end != 0 && writer.dispatched > sweep_end, $sformatf(
          "round %0d: writer dispatched at %0d, after the sweep ended at %0d",
          round,
          writer.dispatched,
          sweep_end
          ));
  endtask

  function automatic int entries_in(int state);
    int count;
    count = 0;
    for (int entry = 0; entry < 2 * NumCores; entry++)
    count += int'(int'(dut.entry_state_q[entry]) == state);
    return count;
  endfunction

  int unsigned fetch_order[$];
  int unsigned records_before;

  initial begin
    void'($urandom(32'h5c4e_d001));
    errors = 0;
    checks = 0;
    ready_percent = 70;
    max_run = 150;
    min_run = 10;
    start_gap_max = 0;
    dispatch_count = 0;
    consume = 1'b1;
    stage_ready_percent = 70;
    for (int core = 0; core < NumCores; core++) size_stall[core] = 1'b0;
`ifndef IPK_SCHED_REAL_UNITS
    reserve_stall = 1'b0;
`endif
    next_tag = 32'h1000_0001;
    cycle_count = 0;
    stream_slot = -1;
`ifndef IPK_SCHED_REAL_UNITS
    key_sweep = 1'b0;
    key_meta  = '0;
`endif
    key_zeroize = '0;
    windows = '0;
    for (int context_id = 0; context_id < NumContexts; context_id++) operand_cursor[context_id] = 0;
    rst_n = 1'b0;
    build_rom_tables();
    staged_checks = 0;
    do_reset();

    $display("phase: two contexts on several rings with four cores busy");
    open_window(0);
    open_window(1);
    setup_ring(0, 0, 1, 2);
    setup_ring(1, 1, 1, 1);
    setup_ring(5, 1, 0, 3);
    fetch_enable = 1'b1;
    for (int job = 0; job < 45; job++) begin
      int ring;
      job_op_e op;
      curve_id_e curve;
      status_e result;
      ring = (job % 3 == 2) ? 5 : job % 3;
      case ($urandom % 6)
        0: op = OpNop;
        1: op = OpEcdsaSign;
        2: op = OpEcdsaVerify;
        3: op = OpEcdh;
        4: op = OpPointMul;
        default: op = OpEcdsaVerify;
      endcase
      curve = (op == OpNop) ? CurveLoaded : curve_id_e'($urandom % 5);
      result = (op == OpEcdsaVerify && $urandom % 3 == 0) ? StatusSigInvalid :
          (op == OpPointMul && $urandom % 4 == 0) ? StatusPointInvalid : StatusOk;
      submit(ring, op, curve, 1'b0, 0, result);
      repeat ($urandom % 30) @(negedge clk);
    end
    wait_idle(400000, "traffic");
    check_records("traffic");
    check(irq_count[0] == 15 && irq_count[1] == 15 && irq_count[5] == 15,
          "one interrupt pulse per record");
    check_all_seen("traffic");
    check(dispatch_count > 20, "jobs reached the cores");

    $display("phase: priority and weights");
    do_reset();
    open_window(0);
    setup_ring(2, 0, 2, 1);
    setup_ring(3, 0, 1, 3);
    setup_ring(4, 0, 1, 1);
    for (int job = 0; job < 6; job++) begin
      submit(2, OpNop, CurveLoaded);
      submit(3, OpNop, CurveLoaded);
      submit(4, OpNop, CurveLoaded);
    end
    read_log.delete();
    fetch_enable = 1'b1;
    wait_idle(20000, "priority");
    check_records("priority");
    check_all_seen("priority");
    fetch_order.delete();
    foreach (read_log[i])
    if (fetched_ring(read_log[i]) >= 0) fetch_order.push_back(fetched_ring(read_log[i]));
    begin
      int unsigned order_expected[18] = '{2, 2, 2, 2, 2, 2, 3, 3, 3, 4, 3, 3, 3, 4, 4, 4, 4, 4};
      check(fetch_order.size() == 18, "eighteen fetches");
      for (int i = 0; i < 18 && i < fetch_order.size(); i++) begin
        check(fetch_order[i] == order_expected[i], $sformatf(
              "fetch %0d from ring %0d, expected %0d", i, fetch_order[i], order_expected[i]));
      end
    end

    $display("phase: descriptor and range checks, bus errors");
    read_log.delete();
    err_log.delete();
    submit(2, OpPointMul, CurveP256, 1'b0, 0, StatusOk, StatusOk, 1);
    begin
      axi_addr_t bad_operand;
      bad_operand = mem_read(ring_base(2) + axi_addr_t'(64 * expected[$].index) + 16);
      wait_idle(20000, "bounds");
      check(!read_touched(bad_operand), "operand range outside the window is never read");
    end
    check(err_log.size() != 0 && err_log[0].status == StatusBounds && !err_log[0].ring_error,
          "error capture of the BOUNDS job");
    submit(2, OpEcdsaSign, CurveP224, 1'b0, 0, StatusOk, StatusOk, 2);
    submit(2, OpNop, CurveP256, 1'b0, 0, StatusOk, StatusBadDescriptor);
    submit(2, OpEcdh, CurveLoaded, 1'b1, 3, StatusOk, StatusKeyPolicy);
    submit(2, OpEcdsaVerify, CurveB233, 1'b0, 0, StatusOk, StatusOk, 0, 1'b1);
    submit(3, OpPointMul, CurveB283, 1'b0, 0, StatusOk, StatusOk, 0, 1'b0, 1'b1);
    submit(3, OpEcdsaSign, CurveP256);
    wait_idle(40000, "checks");
    check_records("checks");
    begin
      int bus_errors;
      bus_errors = 0;
      foreach (err_log[i]) begin
        if (err_log[i].status == StatusBusError) begin
          bus_errors++;
`ifdef IPK_SCHED_REAL_UNITS
          // The bus manager names the start of the failing burst
          begin
            logic near;
            near = 1'b0;
            foreach (read_error[word])
            if (word >= err_log[i].addr[39:3] && word < err_log[i].addr[39:3] + 16) near = 1'b1;
            foreach (write_error[word])
            if (word >= err_log[i].addr[39:3] && word < err_log[i].addr[39:3] + 16) near = 1'b1;
            check(near, "captured address starts the failing burst");
          end
`else
          check(read_error.exists(err_log[i].addr[39:3]) || write_error.exists(err_log[i].addr[39:3]
                ), "captured address is the failing one");
`endif
        end
      end
      check(bus_errors == 2, "both bus errors captured");
    end
    check_all_seen("checks");

    $display("phase: failing completion write");
    setup_ring(6, 0, 0, 1);
    write_error[(queue_base(6)+axi_addr_t'(16*ring_state[6].cq_tail))>>3] = 1'b1;
    submit(6, OpEcdsaVerify, CurveP256);
    submit(6, OpEcdsaVerify, CurveP256);
    wait_idle(40000, "completion write");
    check(ring_state[6].error && ring_state[6].err_cause == 4'd2, "ring error with cause 2");
    check(ring_state[6].cq_tail == 0, "queue tail stays for the failed record");
    check(irq_count[6] == 1, "ring error raises the interrupt");
    check(err_log.size() != 0 && err_log[$].ring_error && err_log[$].ring == 4'd6,
          "ring error captured");
    check(!ring_state[6].busy, "other jobs of the ring discarded");
    expected.delete();
    write_error.delete();
    @(negedge clk);
    ring_reset[6] = 1'b1;
    @(negedge clk);
    ring_reset[6] = 1'b0;
    wait_idle(1000, "ring reset");
    check(!ring_state[6].error && ring_state[6].head == 0 && ring_state[6].cq_tail == 0,
          "ring reset clears the error and the pointers");

    $display("phase: ring abort with jobs queued, staged, running and writing");
    max_run = 3000;
    setup_ring(7, 1, 0, 1);
    for (int job = 0; job < 14; job++) begin
      submit(7, (job % 2) ? OpPointMul : OpEcdsaSign, CurveP256, 1'b0, 0, StatusOk, StatusOk, 0,
             1'b0, 1'b0, 1'b1);
    end
    // Slow bus responses make the abort likely to meet a read command still waiting
    ready_percent = 25;
    repeat (1500) @(negedge clk);
    ring_abort[7] = 1'b1;
    ring_cfg[7].enable = 1'b0;
    @(negedge clk);
    ring_abort[7] = 1'b0;
    @(negedge clk);
    check(ring_state[7].aborting, "ABORTING while fetched jobs remain");
    wait_idle(100000, "abort");
    check(!ring_state[7].aborting, "ABORTING clears");
    ready_percent = 70;
    check_records("abort");
    begin
      int aborted;
      int fetched;
      aborted = 0;
      fetched = 0;
      foreach (expected[i]) begin
        if (expected[i].seen) begin
          word_t record0;
          fetched++;
          for (int slot = 0; slot < 32; slot++) begin
            record0 = mem_read(queue_base(7) + axi_addr_t'(16 * slot));
            if (record0[47:32] == 16'(expected[i].index) && record0[31:0] == expected[i].tag) begin
              check(record0[55:48] inside {StatusOk, StatusAborted}, "abort gives OK or ABORTED");
              if (record0[55:48] == StatusAborted) aborted++;
            end
          end
        end
      end
      check(aborted > 0, "some jobs aborted");
      check(fetched == int'(ring_state[7].head), "one record for every fetched descriptor");
      check(fetched < 14, "descriptors after the abort stay unfetched");
    end
    expected.delete();
    max_run = 150;

    $display("phase: ring reset with jobs in flight");
    max_run = 3000;
    setup_ring(11, 1, 0, 1);
    for (int job = 0; job < 12; job++) begin
      submit(11, (job % 2) ? OpEcdh : OpPointMul, (job % 3) ? CurveP224 : CurveLoaded, 1'b0, 0,
             StatusOk, StatusOk, 0, 1'b0, 1'b0, 1'b1);
    end
    ready_percent = 25;
    repeat (1500) @(negedge clk);
    write_log.delete();
    ring_reset[11] = 1'b1;
    @(negedge clk);
    ring_reset[11] = 1'b0;
    check(ring_state[11].resetting, "RESETTING while jobs remain");
    wait_idle(100000, "ring reset in flight");
    ready_percent = 70;
    check(
        !ring_state[11].resetting && ring_state[11].head == 0 &&
          ring_state[11].cq_tail == 0 && !ring_state[11].busy,
        "ring reset ends with the pointers at 0");
    begin
      int late_records;
      late_records = 0;
      foreach (write_log[i]) begin
        if (write_log[i].addr >= queue_base(
                11
            ) && write_log[i].addr < queue_base(
                11
            ) + 40'h200) begin
          late_records++;
        end
      end
      check(late_records <= 1, "no record after the reset apart from one already on the bus");
    end
    repeat (50) @(negedge clk);
    for (int core = 0; core < NumCores; core++) begin
      check(bank_state[core][0] == BankFree && bank_state[core][1] == BankFree,
            "every bank released after the ring reset");
    end
    expected.delete();
    max_run = 150;

    $display("phase: ring reset and ring abort in the cycle of a job's handoff or take");
    setup_ring(14, 1, 0, 1);
    setup_ring(15, 1, 0, 1);
    write_log.delete();
    dispatch_count = 0;

    // Reset in the cycle of the handoff
    submit(14, OpPointMul, CurveP256);
    wait_handoff(14, "job of ring 14 reaches its handoff");
    ring_reset[14] = 1'b1;
    @(negedge clk);
    ring_reset[14] = 1'b0;
    wait_idle(20000, "ring reset at the handoff");
    check(dispatch_count == 0 && queue_writes(14) == 0,
          "job handed over in the cycle of its ring reset is discarded");
    expected.delete();

    // Abort in the cycle of the handoff
    submit(15, OpPointMul, CurveP256, 1'b0, 0, StatusOk, StatusAborted);
    wait_handoff(15, "job of ring 15 reaches its handoff");
    ring_abort[15] = 1'b1;
    ring_cfg[15].enable = 1'b0;
    @(negedge clk);
    ring_abort[15] = 1'b0;
    wait_idle(20000, "ring abort at the handoff");
    check(dispatch_count == 0, "job handed over in the cycle of its ring abort is not dispatched");
    check_records("ring abort at the handoff");
    check_all_seen("ring abort at the handoff");

    // Reset in the cycle the completion writer takes the finished job
    setup_ring(14, 1, 0, 1);
    write_log.delete();
    submit(14, OpPointMul, CurveP256);
    begin
      int waited;
      waited = 0;
      while (!(dut.u_comp.take_o && int'(dut.entry_job_q[dut.u_comp.take_entry_o].ring) == 14) &&
             waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 4000, "finished job of ring 14 taken by the completion writer");
    end
    ring_reset[14] = 1'b1;
    @(negedge clk);
    ring_reset[14] = 1'b0;
    wait_idle(20000, "ring reset at the completion writer's take");
    check(queue_writes(14) == 0, "job taken in the cycle of its ring reset writes no record");
    expected.delete();

    $display("phase: ring reset or ring error in the cycle a record starts or the ring is granted");
    // Reset in the first cycle of a record command. The record goes out before the reset is
    // answered and is not counted, and a key generation so caught keeps its key.
    for (int round = 0; round < 2; round++) begin
      setup_ring(14, 1, 0, 1);
      write_log.delete();
      reset_answers = 0;
      submit(14, round == 0 ? OpPointMul : OpKeyGen, CurveP256, 1'b0, 9);
      wait_record_start(14);
      ring_reset[14] = 1'b1;
      @(negedge clk);
      ring_reset[14] = 1'b0;
      wait_idle(20000, "ring reset in the first cycle of a record");
      check(reset_answers == 1, "ring reset answered");
      check(ring_state[14].cq_tail == 0 && queue_writes(14) == 1,
            "record already started goes out and is not counted");
      if (round == 1) begin
        check(key_meta[9].valid && !key_meta[9].pending,
              "key generation whose record went out keeps its key");
      end
      expected.delete();
    end

    // Reset while the key generation's Q is being written, before its record
    setup_ring(14, 1, 0, 1);
    write_log.delete();
    sched_wipes = 0;
    submit(14, OpKeyGen, CurveP256, 1'b0, 9);
    begin
      int waited;
      waited = 0;
      while (!(wr_cmd_valid && wr_cmd.addr == expected[$].result_addr) && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 4000, "Q write of the key generation starts");
    end
    ring_reset[14] = 1'b1;
    @(negedge clk);
    ring_reset[14] = 1'b0;
    wait_idle(20000, "ring reset during a Q write");
    check(queue_writes(14) == 0, "key generation reset before its record writes none");
    check(!key_meta[9].valid && !key_meta[9].pending && sched_wipes == 1,
          "key generation reset before its record wipes its slot");
    expected.delete();

    // Reset in the cycle a ring with ENABLE still set is granted its next descriptor. ipk_host
    // clears ENABLE with the reset pulse, but the scheduler does not rely on that.
    setup_ring(15, 1, 0, 1);
    ring_cfg[15].tail = ring_state[15].head;
    checked_tail[15]  = int'(ring_state[15].cq_tail);
    wait_idle(20000, "ring 15 idle");
    write_log.delete();
    submit(15, OpEcdsaVerify, CurveP256);
    ring_cfg[15].tail = (ring_cfg[15].tail - 1'b1) & 12'h1f;
    @(negedge clk);
    ring_cfg[15].tail = (ring_cfg[15].tail + 1'b1) & 12'h1f;
    ring_reset[15] = 1'b1;
    @(negedge clk);
    ring_reset[15] = 1'b0;
    wait_idle(20000, "ring reset in the cycle of a grant");
    check(queue_writes(15) == 0 && ring_state[15].cq_tail == 0,
          "job granted in the cycle of its ring reset writes no record");
    expected.delete();

    // Ring error from a failed record in the cycle the ring is granted its next descriptor
    setup_ring(13, 1, 0, 1);
    ring_cfg[13].tail = ring_state[13].head;
    checked_tail[13]  = int'(ring_state[13].cq_tail);
    write_log.delete();
    write_error[(queue_base(13)+axi_addr_t'(16*ring_state[13].cq_tail))>>3] = 1'b1;
    submit(13, OpEcdsaVerify, CurveP256);
    submit(13, OpEcdsaVerify, CurveP256);
    ring_cfg[13].tail = (ring_cfg[13].tail - 1'b1) & 12'h1f;
    begin
      int waited;
      waited = 0;
      while (!(dut.comp_ring_error && int'(dut.comp_ring) == 13) && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 20000, "record of ring 13 fails");
    end
    write_error.delete();
    ring_cfg[13].tail = (ring_cfg[13].tail + 1'b1) & 12'h1f;
    wait_idle(20000, "ring error in the cycle of a grant");
    check(ring_state[13].error && ring_state[13].cq_tail == 0 && queue_writes(13) == 1,
          "job granted in the cycle of its ring error writes no record");
    expected.delete();
    ring_reset[13] = 1'b1;
    @(negedge clk);
    ring_reset[13] = 1'b0;
    wait_idle(1000, "ring reset after the ring error");

    $display("phase: ring reset ending while ENABLE and an old RING_TAIL are still offered");
    // A RESET written with ENABLE used to leave ENABLE set until the register block saw the done
    // pulse. Here ENABLE stays set through the reset, so the done cycle offers the ring with
    // RING_TAIL ahead of the cleared RING_HEAD. Round 0 resets an idle ring, round 1 a ring
    // whose jobs are on the cores.
    for (int round = 0; round < 2; round++) begin
      int waited;
      int ring_reads;
      int unsigned dispatched;
      setup_ring(15, 1, 0, 1);
      dispatched = dispatch_count;
      if (round == 0) begin
        for (int job = 0; job < 3; job++) submit(15, OpNop, CurveLoaded);
        wait_idle(20000, "ring 15 before its reset");
        check_records("ring 15 before its reset");
        check_all_seen("ring 15 before its reset");
      end else begin
        // With the real bus manager a descriptor read reaches the bus some cycles after its
        // fetch, so both reads are awaited before the reset
        read_log.delete();
        submit(15, OpPointMul, CurveP256);
        submit(15, OpEcdsaVerify, CurveP256);
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
          ring_reads = 0;
          foreach (read_log[i]) if (fetched_ring(read_log[i]) == 15) ring_reads++;
        end while (!(ring_reads == 2 && dispatch_count != dispatched) && waited < 4000);
        check(waited < 4000 && ring_state[15].busy, "ring 15 jobs fetched and on a core");
      end

      watch_ring = 15;
      watch_grants = 0;
      watch_fetches = 0;
      read_log.delete();
      ring_reset[15] = 1'b1;
      @(negedge clk);
      ring_reset[15] = 1'b0;
      waited = 0;
      while (!ring_reset_done[15] && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
      check(waited < 20000, $sformatf("round %0d: ring 15 reset ends", round));

      // Done cycle
      check(fetch_enable && ring_cfg[15].enable && ring_cfg[15].tail != 0, $sformatf(
            "round %0d: done cycle offers ENABLE and RING_TAIL %0d ahead of RING_HEAD",
            round,
            ring_cfg[15].tail
            ));
      check(ring_state[15].resetting, $sformatf("round %0d: RESETTING in the done cycle", round));
      check(ring_state[15].head == 0 && ring_state[15].cq_tail == 0, $sformatf(
            "round %0d: pointers at 0 in the done cycle", round));

      repeat (2) @(negedge clk);
      check(!ring_cfg[15].enable && ring_cfg[15].tail == 0 && ring_cfg[15].cq_head == 0, $sformatf(
            "round %0d: model clears ENABLE and the pointers after the done", round));
      repeat (60) @(negedge clk);
      ring_reads = 0;
      foreach (read_log[i]) if (fetched_ring(read_log[i]) == 15) ring_reads++;
      check(watch_grants == 0 && watch_fetches == 0 && ring_reads == 0, $sformatf(
            "round %0d: grants %0d, fetches %0d, descriptor reads %0d of ring 15 after its reset",
            round,
            watch_grants,
            watch_fetches,
            ring_reads
            ));
      check(
          !ring_state[15].resetting && ring_state[15].head == 0 &&
            ring_state[15].cq_tail == 0 && !ring_state[15].busy,
          $sformatf("round %0d: ring 15 left idle with its pointers at 0", round));
      watch_ring = -1;
      expected.delete();
    end

    // The ring starts again from index 0
    setup_ring(15, 1, 0, 1);
    submit(15, OpNop, CurveLoaded);
    submit(15, OpEcdsaVerify, CurveP256);
    wait_idle(20000, "ring 15 after its reset");
    check_records("ring 15 after its reset");
    check_all_seen("ring 15 after its reset");

    $display("phase: key generation then signing on one slot in one ring");
    open_window(2);
    open_window(3);
    setup_ring(8, 2, 0, 1);
    setup_ring(9, 3, 0, 1);
    submit(8, OpKeyGen, CurveP256, 1'b0, 5);
    submit(8, OpEcdsaSign, CurveP256, 1'b1, 5);
    submit(8, OpEcdsaSign, CurveP256, 1'b1, 5);
    wait_idle(40000, "key order");
    check(key_meta[5].valid && key_meta[5].owner == 4'd2, "slot 5 holds the new key");
    submit(9, OpKeyLoad, CurveP256, 1'b0, 5, StatusOk, StatusKeyPolicy);
    wait_idle(40000, "foreign key load");
    check(key_meta[5].valid && key_meta[5].owner == 4'd2, "foreign key load leaves the slot");
    check_records("keys");
    check_all_seen("keys");

    $display("phase: failing writers wipe their slot, slot rules come before staging errors");
    sched_wipes = 0;
    submit(8, OpKeyLoad, CurveP256, 1'b0, 6, StatusOk, StatusOk, 0, 1'b1);
    wait_idle(40000, "key load with a failed operand read");
    check(!key_meta[6].valid && !key_meta[6].pending && key_meta[6].generation == 8'd2,
          "key load with a failed read reserved and then wiped its slot");
    submit(8, OpKeyGen, CurveP256, 1'b0, 7, StatusOk, StatusOk, 0, 1'b0, 1'b1);
    wait_idle(40000, "key generation with a failed Q write");
    check(!key_meta[7].valid && !key_meta[7].pending, "failed Q write wipes the new key");
    check(sched_wipes == 2, "two wipes from the scheduler");
    submit(9, OpEcdsaSign, CurveP256, 1'b1, 5, StatusOk, StatusKeyPolicy, 0, 1'b1);
    wait_idle(40000, "foreign slot with a failed read");
    check(key_meta[5].valid && key_meta[5].owner == 4'd2, "foreign reader leaves the slot");
    check_records("writers");
    check_all_seen("writers");

    $display("phase: key writer behind a stream of readers of its slot from other rings");
    setup_ring(12, 2, 0, 1);
    setup_ring(13, 2, 0, 1);
    submit(8, OpKeyGen, CurveP256, 1'b0, 12);
    wait_idle(40000, "stream key");
    check(key_meta[12].valid && key_meta[12].owner == 4'd2, "slot 12 holds a key of context 2");
    stream_slot = 12;
    slot_log.delete();
    min_run = 400;
    max_run = 200;
    dispatch_count = 0;
    for (int job = 0; job < 24; job++) begin
      submit((job % 2) ? 13 : 12, (job % 3 == 2) ? OpEcdh : OpEcdsaSign, CurveP256, 1'b1, 12);
    end
    begin
      int waited;
      waited = 0;
      while (dispatch_count < 6 && waited < 20000) begin
        @(negedge clk);
        waited++;
      end
    end
    submit(8, OpKeyGen, CurveP256, 1'b0, 12);
    wait_idle(100000, "reader stream");
    check_records("reader stream");
    check_all_seen("reader stream");
    check(key_meta[12].valid && key_meta[12].owner == 4'd2, "slot 12 holds the second key");
    begin
      int writers;
      int earlier;
      int later;
      int unsigned last_done;
      slot_job_t writer;
      writers = count_writers(writer);
      check(writers == 1, "one writer in the stream");
      earlier = 0;
      later = 0;
      last_done = 0;
      foreach (slot_log[i]) begin
        if (!slot_log[i].writer && writers == 1) begin
          if (slot_log[i].dispatched < writer.dispatched) begin
            earlier++;
            if (slot_log[i].done > last_done) last_done = slot_log[i].done;
            check(slot_log[i].done < writer.dispatched,
                  "reader dispatched before the writer is done before the writer is dispatched");
          end
          if (slot_log[i].staged > writer.staged) begin
            later++;
            check(slot_log[i].dispatched > writer.dispatched, $sformatf(
                  "reader staged at %0d after the writer (%0d) dispatched at %0d, after the writer (%0d)",
                  slot_log[i].staged,
                  writer.staged,
                  slot_log[i].dispatched,
                  writer.dispatched
                  ));
          end
        end
      end
      check(earlier > 0 && later > 0, $sformatf(
            "readers run before (%0d) and are staged after (%0d) the writer", earlier, later));
      check(writer.dispatched <= last_done + 64, $sformatf(
            "writer dispatched at %0d, within 64 cycles of the last earlier reader done at %0d",
            writer.dispatched,
            last_done
            ));
      $display(
          "writer staged at %0d, dispatched at %0d after %0d readers (last done at %0d), %0d readers after it",
          writer.staged, writer.dispatched, earlier, last_done, later);
    end
    stream_slot = -1;
    min_run = 10;
    max_run = 150;

    $display("phase: readers behind a key generation, whose Q write succeeds and then fails");
    min_run = 400;
    max_run = 200;
    for (int round = 0; round < 2; round++) begin
      logic [31:0] writer_tag;
      logic [31:0] same_ring_tag;
      logic [31:0] other_ring_tag;
      status_e reader_status;
      int waited;
      reader_status = round == 0 ? StatusOk : StatusKeyPolicy;
      writer_tag = next_tag;
      submit(8, OpKeyGen, CurveP256, 1'b0, 7, StatusOk, StatusOk, 0, 1'b0, 1'(round));
      same_ring_tag = next_tag;
      submit(8, OpEcdh, CurveP256, 1'b1, 7, StatusOk, reader_status);
      waited = 0;
      while (!key_meta[7].pending && waited < 4000) begin
        @(negedge clk);
        waited++;
      end
      check(key_meta[7].pending, $sformatf("round %0d: slot 7 pending for the writer", round));
      other_ring_tag = next_tag;
      submit(12, OpEcdsaSign, CurveP256, 1'b1, 7, StatusOk, reader_status);
      wait_idle(40000, "readers behind a writer");
      check_records("readers behind a writer");
      check_all_seen("readers behind a writer");
      check(key_meta[7].valid == (round == 0), $sformatf(
            "round %0d: slot 7 valid only after a writer that ended OK", round));
      check(record_cycle.exists(writer_tag) && record_cycle.exists(same_ring_tag
            ) && record_cycle.exists(other_ring_tag), "records of the writer and its readers");
      check(
          record_cycle[same_ring_tag] > record_cycle[writer_tag] &&
              record_cycle[other_ring_tag] > record_cycle[writer_tag],
          $sformatf(
          "round %0d: readers' records at %0d and %0d after the writer's at %0d",
          round,
          record_cycle[same_ring_tag],
          record_cycle[other_ring_tag],
          record_cycle[writer_tag]
          ));
    end
    min_run = 10;
    max_run = 150;

    $display("phase: zeroize against a running signature");
    max_run = 1000;
    min_run = 2000;
    submit(8, OpEcdsaSign, CurveP256, 1'b1, 5, StatusOk, StatusKeyPolicy);
    repeat (400) @(negedge clk);
    key_zeroize = '{all: 1'b0, slot: 5'd5};
    key_zeroize_valid = 1'b1;
`ifndef IPK_SCHED_REAL_UNITS
    clear_slot(5);
`endif
    @(negedge clk);
    key_zeroize_valid = 1'b0;
    wait_idle(40000, "zeroize");
    check_records("zeroize");
    check_all_seen("zeroize");
    max_run = 150;
    min_run = 10;

    $display("phase: zeroize with a key writer and a reader staged behind a running reader");
    submit(8, OpKeyGen, CurveP256, 1'b0, 14);
    wait_idle(40000, "writer zeroize key");
    for (int round = 0; round < 2; round++) begin
      stream_slot = 14;
      slot_log.delete();
      min_run = 3000;
      max_run = 200;
      sweep_seen = 1'b0;
      sweep_end = 0;
      submit(8, OpEcdsaSign, CurveP256, 1'b1, 14, StatusOk, StatusKeyPolicy);
      repeat (400) @(negedge clk);
      submit(12, OpKeyGen, CurveP256, 1'b0, 14);
      submit(13, OpEcdsaSign, CurveP256, 1'b1, 14, StatusOk, StatusKeyPolicy);
      repeat (600) @(negedge clk);
      // Entry states 2 and 3 are staged and dispatched
      check(entries_in(3) == 1 && entries_in(2) == 2, $sformatf(
            "round %0d: one reader running, writer and reader staged", round));
      key_zeroize = '{all: 1'(round), slot: 5'd14};
      key_zeroize_valid = 1'b1;
`ifndef IPK_SCHED_REAL_UNITS
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (round == 1 || slot == 14) clear_slot(slot);
      end
`endif
      @(negedge clk);
      key_zeroize_valid = 1'b0;
`ifndef IPK_SCHED_REAL_UNITS
      key_sweep = 1'b1;
      repeat (300) @(negedge clk);
      key_sweep = 1'b0;
`endif
      check_writer_after_sweep("writer zeroize", 14, round);
    end
    stream_slot = -1;
    max_run = 150;
    min_run = 10;

    $display("phase: a job for a free core is not held back by one for a stalled core");
    begin
      int unsigned staged_at;
      int unsigned dispatched_at;
      repeat (50) @(negedge clk);
      stage_ready_percent = 100;
      size_stall[0] = 1'b1;
      submit(2, OpEcdsaVerify, CurveP256);
      for (int wait_cycles = 0; wait_cycles < 2000 && dut.entry_state_q[0] != 3'd2; wait_cycles++)
      @(negedge clk);
      submit(8, OpEcdsaVerify, CurveP256);
      for (int wait_cycles = 0; wait_cycles < 2000 && dut.entry_state_q[2] != 3'd2; wait_cycles++)
      @(negedge clk);
      check(dut.entry_state_q[0] == 3'd2 && dut.entry_state_q[2] == 3'd2, $sformatf(
            "jobs staged on cores 0 and 1 (entries %x, front state %0d)",
            dut.entry_state_q,
            dut.u_front.state_q
            ));
      staged_at = cycle_count;
      dispatched_at = 0;
      for (int wait_cycles = 0; wait_cycles < 2000 && dispatched_at == 0; wait_cycles++) begin
        if (dispatch_valid[1] && dispatch_ready[1]) dispatched_at = cycle_count;
        @(negedge clk);
      end
      check(dispatched_at != 0 && dispatched_at - staged_at < 10, $sformatf(
            "job for core 1 staged at %0d dispatched at %0d, core 0 refusing its size word",
            staged_at,
            dispatched_at
            ));
      check(dut.entry_state_q[0] == 3'd2, "job for the stalled core 0 still staged");
      size_stall[0] = 1'b0;
      stage_ready_percent = 70;
      wait_idle(40000, "stalled core");
      check_records("stalled core");
      check_all_seen("stalled core");
    end

    $display("phase: zeroize of a key writer whose reservation waits behind a sweep");
    for (int round = 0; round < 2; round++) begin
      stream_slot = 20;
      slot_log.delete();
      sweep_seen = 1'b0;
      sweep_end  = 0;
`ifdef IPK_SCHED_REAL_UNITS
      // Zeroize slot 3 in the cycle the dispatcher takes the writer, so that the key store is
      // sweeping when the reservation is asked for
      submit(12, OpKeyGen, CurveP256, 1'b0, 20);
      for (int wait_cycles = 0; wait_cycles < 2000 && !dut.u_dispatch.scan_reserve; wait_cycles++)
      @(negedge clk);
      key_zeroize = '{all: 1'b0, slot: 5'd3};
      key_zeroize_valid = 1'b1;
      @(negedge clk);
      check(dut.u_dispatch.rs_state_q == 2'd1 && !key_reserve_ready, $sformatf(
            "round %0d: writer's reservation waiting when its slot is zeroized", round));
`else
      // The key store model holds the reservation back as a sweep would
      reserve_stall = 1'b1;
      submit(12, OpKeyGen, CurveP256, 1'b0, 20);
      for (
          int wait_cycles = 0;
          wait_cycles < 2000 && !(key_reserve_valid && !key_reserve.wipe);
          wait_cycles++
      )
      @(negedge clk);
      check(key_reserve_valid && !key_reserve.wipe, $sformatf(
            "round %0d: writer asks for its reservation", round));
      key_sweep = 1'b1;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (round == 1 || slot == 20) clear_slot(slot);
      end
`endif
      // Zeroize the writer's slot, or all slots, while its reservation waits
      key_zeroize = '{all: 1'(round), slot: 5'd20};
      key_zeroize_valid = 1'b1;
      @(negedge clk);
      key_zeroize_valid = 1'b0;
      submit(2, OpEcdsaVerify, CurveP256);
`ifndef IPK_SCHED_REAL_UNITS
      repeat (300) @(negedge clk);
      key_sweep = 1'b0;
      reserve_stall = 1'b0;
`endif
      check_writer_after_sweep("writer reservation zeroize", 20, round);
    end
    stream_slot = -1;

`ifndef IPK_SCHED_REAL_UNITS
    $display("phase: zeroize of a key writer whose reservation waits behind a slot wipe");
    for (int round = 0; round < 2; round++) begin
      stream_slot = 20;
      slot_log.delete();
      sweep_seen = 1'b0;
      sweep_end  = 0;
      // A key load of slot 9 that fails on its core leaves a wipe on the key port, and the key
      // store model holds it there
      submit(13, OpKeyLoad, CurveP256, 1'b0, 9, StatusScalarInvalid);
      for (int wait_cycles = 0; wait_cycles < 2000 && !key_meta[9].pending; wait_cycles++)
      @(negedge clk);
      reserve_stall = 1'b1;
      for (
          int wait_cycles = 0;
          wait_cycles < 4000 && !(key_reserve_valid && key_reserve.wipe);
          wait_cycles++
      )
      @(negedge clk);
      check(key_reserve_valid && key_reserve.wipe && key_reserve.slot == 5'd9, $sformatf(
            "round %0d: wipe of slot 9 waiting on the key port", round));
      submit(12, OpKeyGen, CurveP256, 1'b0, 20);
      for (
          int wait_cycles = 0;
          wait_cycles < 2000 && dut.u_dispatch.rs_state_q != 2'd1;
          wait_cycles++
      )
      @(negedge clk);
      repeat (3) @(negedge clk);
      check(
          dut.u_dispatch.rs_state_q == 2'd1 && key_reserve_valid && key_reserve.wipe, $sformatf(
          "round %0d: writer's reservation waiting behind the wipe when its slot is zeroized", round
          ));
      key_zeroize = '{all: 1'(round), slot: 5'd20};
      key_zeroize_valid = 1'b1;
      for (int slot = 0; slot < NumSlots; slot++) begin
        if (round == 1 || slot == 20) clear_slot(slot);
      end
      @(negedge clk);
      key_zeroize_valid = 1'b0;
      key_sweep = 1'b1;
      repeat (300) @(negedge clk);
      check(
          dut.entry_state_q[dut.u_dispatch.rs_entry_q] == 3'd2 && dut.u_dispatch.rs_state_q == 2'd1,
          $sformatf("round %0d: writer still staged with its reservation open", round));
      key_sweep = 1'b0;
      reserve_stall = 1'b0;
      check_writer_after_sweep("writer reservation behind a wipe", 20, round);
      check(!key_meta[9].valid && !key_meta[9].pending, $sformatf(
            "round %0d: slot 9 of the failed key load left empty", round));
    end
    stream_slot = -1;
`endif

    $display("phase: zeroize with a key reader still in the front end behind a writer of its slot");
    begin
      min_run = 3000;
      max_run = 200;
      submit(12, OpEcdsaSign, CurveP256, 1'b1, 20, StatusOk, StatusKeyPolicy);
      repeat (400) @(negedge clk);
      submit(13, OpKeyGen, CurveP256, 1'b0, 20);
      submit(13, OpEcdsaSign, CurveP256, 1'b1, 20, StatusOk, StatusKeyPolicy);
      for (
          int wait_cycles = 0;
          wait_cycles < 4000 && !(dut.u_front.state_q == 4'd10 &&
           dut.u_front.job_q.ring == 4'd13 && dut.u_front.job_q.op == OpEcdsaSign);
          wait_cycles++
      )
      @(negedge clk);
      check(dut.u_front.state_q == 4'd10 && dut.u_front.job_q.op == OpEcdsaSign,
            "reader of slot 20 being staged at the zeroize");
      key_zeroize = '{all: 1'b0, slot: 5'd20};
      key_zeroize_valid = 1'b1;
`ifndef IPK_SCHED_REAL_UNITS
      clear_slot(20);
`endif
      @(negedge clk);
      key_zeroize_valid = 1'b0;
`ifndef IPK_SCHED_REAL_UNITS
      key_sweep = 1'b1;
      repeat (300) @(negedge clk);
      key_sweep = 1'b0;
`endif
      wait_idle(40000, "reader in the front end");
      check_records("reader in the front end");
      check_all_seen("reader in the front end");
      check(key_meta[20].valid && key_meta[20].owner == 4'd2,
            "slot 20 holds the key of the writer staged before the zeroize");
      min_run = 10;
      max_run = 150;
    end

    $display("phase: saturated cores start their next job within a few cycles");
    max_run = 2000;
    setup_ring(10, 0, 0, 1);
    start_gap_max = 0;
    for (int job = 0; job < 20; job++) submit(10, OpEcdsaVerify, CurveP256);
    wait_idle(200000, "throughput");
    check(start_gap_max <= 4, $sformatf("start gap %0d cycles", start_gap_max));
    check_records("throughput");
    check_all_seen("throughput");
    max_run = 150;

    $display("phase: completion write failing during a ring abort");
    begin
      int fetched;
      max_run = 1000;
      min_run = 3000;
      setup_ring(6, 0, 0, 1);
      write_log.delete();
      err_log.delete();
      irq_count[6] = 0;
      // The first record of the ring, which will be an ABORTED one, gets a bus error
      write_error[(queue_base(6)+axi_addr_t'(16*ring_state[6].cq_tail))>>3] = 1'b1;
      for (int job = 0; job < 6; job++) begin
        submit(6, OpPointMul, CurveP256, 1'b0, 0, StatusOk, StatusAborted);
      end
      repeat (600) @(negedge clk);
      check(ring_state[6].busy && ring_state[6].cq_tail == 0 && queue_writes(6) == 0,
            "jobs of ring 6 in flight with no record yet");
      ring_abort[6] = 1'b1;
      ring_cfg[6].enable = 1'b0;
      @(negedge clk);
      ring_abort[6] = 1'b0;
      check(ring_state[6].aborting, "ABORTING after the abort");
      fetched = int'(ring_state[6].head);
      wait_idle(100000, "record failing during an abort");
      check(ring_state[6].error && ring_state[6].err_cause == 4'd2,
            "failed ABORTED record puts the ring in error with cause 2");
      check(!ring_state[6].aborting && !ring_state[6].busy,
            "ABORTING and BUSY clear once the other aborted jobs are discarded");
      check(ring_state[6].cq_tail == 0 && queue_writes(6) == 1,
            "no record written after the failed one, and the queue tail stays");
      check(int'(ring_state[6].head) == fetched && fetched > 1, $sformatf(
            "RING_HEAD stays at %0d after the abort and the error", fetched));
      check(irq_count[6] == 1, "one interrupt, for the ring error");
      check(
          err_log.size() == 1 && err_log[0].ring_error && err_log[0].ring == 4'd6 &&
              err_log[0].status == StatusBusError,
          "only the ring error captured");
      expected.delete();
      write_error.delete();
      ring_reset[6] = 1'b1;
      @(negedge clk);
      ring_reset[6] = 1'b0;
      wait_idle(1000, "ring reset after the abort");
      check(
          !ring_state[6].error && !ring_state[6].aborting && ring_state[6].head == 0 &&
              ring_state[6].cq_tail == 0,
          "ring reset clears the error and the pointers");
      max_run = 150;
      min_run = 10;
    end

    $display("phase: two key writers of one empty slot waiting at dispatch together");
    for (int round = 0; round < 2; round++) begin
      int slot;
      int other_ring;
      key_generation_t generation;
      int first;
      int second;
      slot = 22 + round;
      // Round 0: contexts 2 and 3. Round 1: two rings of context 2.
      other_ring = (round == 0) ? 9 : 13;
      stream_slot = slot;
      slot_log.delete();
      pending_end.delete();
      pending_seen = 1'b0;
      // A sweep holds both writers at dispatch while they are staged
`ifdef IPK_SCHED_REAL_UNITS
      key_zeroize = '{all: 1'b1, slot: 5'd0};
      key_zeroize_valid = 1'b1;
      @(negedge clk);
      key_zeroize_valid = 1'b0;
`else
      key_sweep = 1'b1;
`endif
      repeat (2) @(negedge clk);
      check(!key_meta[slot].valid && !key_meta[slot].pending, $sformatf(
            "round %0d: slot %0d empty", round, slot));
      generation = key_meta[slot].generation;
      submit(8, OpKeyGen, CurveP256, 1'b0, slot, StatusOk, StatusOk, 0, 1'b0, 1'b0, round == 0);
      first = expected.size() - 1;
      submit(other_ring, OpKeyGen, CurveP256, 1'b0, slot, StatusOk, StatusOk, 0, 1'b0, 1'b0,
             round == 0);
      second = expected.size() - 1;
      for (int wait_cycles = 0; wait_cycles < 400 && entries_in(2) != 2; wait_cycles++)
      @(negedge clk);
      check(entries_in(2) == 2 && key_sweep, $sformatf(
            "round %0d: both writers staged while the sweep holds them", round));
`ifndef IPK_SCHED_REAL_UNITS
      key_sweep = 1'b0;
`endif
      wait_idle(40000, "two writers");
      check_records("two writers");
      if (round == 0) begin
        logic [7:0] status[2];
        int rings[2];
        rings[0]  = 8;
        rings[1]  = other_ring;
        // check_records has matched each record to its job and kept its status
        status[0] = expected[first].seen ? expected[first].seen_status : 8'hff;
        status[1] = expected[second].seen ? expected[second].seen_status : 8'hff;
        check(
            (status[0] == StatusOk && status[1] == StatusKeyPolicy) ||
                (status[0] == StatusKeyPolicy && status[1] == StatusOk),
            $sformatf(
            "writers of contexts 2 and 3 end %02x and %02x, one OK and one KEY_POLICY",
            status[0],
            status[1]
            ));
        check(
            key_meta[slot].valid && !key_meta[slot].pending &&
                key_meta[slot].owner == ring_cfg[status[0] == StatusOk ? rings[0] : rings[1]].context_id,
            "slot holds the key of the writer that ended OK");
        check(key_meta[slot].generation == generation + key_generation_t'(2),
              "one reservation and one commit, the refused writer changes nothing");
      end else begin
        slot_job_t earlier;
        slot_job_t later;
        check(slot_log.size() == 2 && pending_end.size() == 2,
              "round 1: both writers ran, each leaving the slot PENDING until its commit");
        if (slot_log.size() == 2 && pending_end.size() == 2) begin
          earlier = slot_log[0].dispatched < slot_log[1].dispatched ? slot_log[0] : slot_log[1];
          later   = slot_log[0].dispatched < slot_log[1].dispatched ? slot_log[1] : slot_log[0];
          check(later.staged < earlier.dispatched && later.dispatched > pending_end[0], $sformatf(
                "second writer of context 2 staged at %0d and dispatched at %0d, after the first (dispatched at %0d) left the slot PENDING at %0d",
                later.staged,
                later.dispatched,
                earlier.dispatched,
                pending_end[0]
                ));
        end
        check(key_meta[slot].valid && !key_meta[slot].pending && key_meta[slot].owner == 4'd2,
              "slot holds a key of context 2");
        check(key_meta[slot].generation == generation + key_generation_t'(4),
              "two reservations and two commits");
      end
      check_all_seen("two writers");
    end
    stream_slot = -1;

    $display("phase: RING_TAIL written behind RING_HEAD");
    begin
      int start;
      int count;
      int order [$];
      count = 29;
      ring_cfg[10].enable = 1'b0;
      start = int'(ring_state[10].head);
      check(start == int'(ring_cfg[10].tail) && start != 0, $sformatf(
            "ring 10 at head %0d with nothing to fetch", start));
      // Descriptors from the head on, across the wrap; submit moves the tail as it goes
      for (int job = 0; job < count; job++) begin
        if (job % 2 != 0) submit(10, OpEcdsaVerify, CurveP256);
        else submit(10, OpNop, CurveLoaded);
      end
      ring_cfg[10].tail   = 12'(start);
      ring_cfg[10].enable = 1'b1;
      read_log.delete();
      repeat (200) @(negedge clk);
      check(int'(ring_state[10].head) == start && read_log.size() == 0,
            "RING_TAIL equal to RING_HEAD fetches nothing");
      // From head 20 a tail of 17 is 29 descriptors ahead, modulo 32
      ring_cfg[10].tail = 12'((start + count) % 32);
      check(int'(ring_cfg[10].tail) < start, "RING_TAIL written behind RING_HEAD");
      wait_idle(100000, "tail behind the head");
      check_records("tail behind the head");
      check_all_seen("tail behind the head");
      check(ring_state[10].head == ring_cfg[10].tail, "ring 10 fetched up to its tail");
      foreach (read_log[i]) begin
        if (fetched_ring(read_log[i]) == 10) begin
          order.push_back(int'((read_log[i].addr - ring_base(10)) >> 6));
        end
      end
      check(order.size() == count, $sformatf("%0d descriptors fetched", order.size()));
      foreach (order[i]) begin
        check(order[i] == (start + i) % 32, $sformatf(
              "fetch %0d reads index %0d, expected %0d", i, order[i], (start + i) % 32));
      end
    end

    $display("phase: reset in mid-traffic, then work in the first cycle after it");
    for (int job = 0; job < 8; job++) submit(0, OpEcdsaVerify, CurveP256);
    repeat (300) @(negedge clk);
    do_reset();
    open_window(0);
    setup_ring(0, 0, 0, 1);
    fetch_enable = 1'b1;
    submit(0, OpPointMul, CurveB233);
    submit(0, OpEcdsaVerify, CurveLoaded);
    wait_idle(40000, "after reset");
    check_records("after reset");
    check_all_seen("after reset");

    $display("phase: Edwards curves, operation against the curve form, EDDSA_VERIFY fields");
    do_reset();
    open_window(0);
    open_window(2);
    setup_ring(0, 0, 0, 1);
    setup_ring(1, 2, 0, 1);
    fetch_enable = 1'b1;
    long_blocks = 0;
    dispatch_count = 0;
    // ECDSA on an Edwards curve and EDDSA_VERIFY on a short-Weierstrass one, ROM and loaded
    submit(0, OpEcdsaSign, CurveEd25519, .forced(StatusBadDescriptor));
    submit(0, OpEcdsaVerify, CurveEd25519, .forced(StatusBadDescriptor));
    submit(0, OpEddsaVerify, CurveP256, .forced(StatusBadDescriptor));
    submit(0, OpEddsaVerify, CurveB283, .forced(StatusBadDescriptor));
    submit(0, OpEddsaVerify, CurveLoaded, .forced(StatusBadDescriptor), .table_field(0));
    submit(0, OpEddsaVerify, CurveLoaded, .forced(StatusBadDescriptor), .table_field(1),
           .table_words(5));
    submit(0, OpEcdsaSign, CurveLoaded, .forced(StatusBadDescriptor), .table_field(2));
    submit(0, OpEcdsaVerify, CurveLoaded, .forced(StatusBadDescriptor), .table_field(2));
    // A header that breaks a rule ranks before the form
    submit(0, OpEddsaVerify, CurveLoaded, .forced(StatusCurveInvalid), .table_field(3));
    submit(0, OpEcdsaVerify, CurveLoaded, .forced(StatusCurveInvalid), .table_field(2),
           .table_words(1));
    // EDDSA_VERIFY takes no digest, no result, no slot and no key flag
    submit(0, OpEddsaVerify, CurveEd25519, .forced(StatusBadDescriptor), .extra_digest(256));
    submit(0, OpEddsaVerify, CurveEd25519, .forced(StatusBadDescriptor), .extra_digest(1));
    submit(0, OpEddsaVerify, CurveEd25519, .forced(StatusBadDescriptor), .extra_result(1'b1));
    submit(0, OpEddsaVerify, CurveEd25519, 1'b1, 0, .forced(StatusBadDescriptor));
    submit(0, OpEddsaVerify, CurveEd25519, 1'b0, 4, .forced(StatusBadDescriptor));
    submit(0, OpEddsaVerify, CurveEd25519, .forced(StatusBadDescriptor), .extra_flags(8'h10));
    submit(0, OpEddsaVerify, CurveEd25519, .forced(StatusBadDescriptor), .extra_flags(8'h02));
    // COFACTORED belongs to EDDSA_VERIFY alone
    submit(0, OpPointMul, CurveEd25519, .forced(StatusBadDescriptor), .extra_flags(8'h08));
    submit(0, OpEcdh, CurveEd25519, .forced(StatusBadDescriptor), .extra_flags(8'h08));
    submit(0, OpEcdsaVerify, CurveP256, .forced(StatusBadDescriptor), .extra_flags(8'h08));
    submit(0, OpPointMul, CurveLoaded, .forced(StatusBadDescriptor), .table_field(2),
           .extra_flags(8'h08));
    wait_idle(40000, "Edwards descriptor checks");
    check_records("Edwards descriptor checks");
    check_all_seen("Edwards descriptor checks");
    check(dispatch_count == 0, "no failed Edwards descriptor reached a core");

    // Accepted jobs, with the staged table, job word and whole operand block checked. A
    // nine-word EDDSA_VERIFY block of 54 words runs on into the result area of the bank.
    submit(0, OpEddsaVerify, CurveEd25519, .extra_flags(8'h08));
    submit(0, OpEddsaVerify, CurveEd25519, .core_result(StatusSigInvalid));
    submit(0, OpEddsaVerify, CurveLoaded, .table_field(2), .table_words(9), .extra_flags(8'h08));
    submit(0, OpEddsaVerify, CurveLoaded, .table_field(2), .table_words(9));
    submit(0, OpEddsaVerify, CurveLoaded, .table_field(2), .table_words(2));
    submit(0, OpPointMul, CurveEd25519);
    submit(0, OpEcdh, CurveEd25519);
    submit(0, OpPointMul, CurveLoaded, .table_field(2), .table_words(9));
    submit(0, OpEcdh, CurveLoaded, .table_field(2), .table_words(3));
    wait_idle(40000, "Edwards jobs");
    check_records("Edwards jobs");
    check_all_seen("Edwards jobs");
    check(dispatch_count == 9, "every Edwards job reached a core");
    check(long_blocks == 2, "both 54-word operand blocks staged whole");

    // A slot key of edwards25519 serves edwards25519 jobs only
    submit(1, OpKeyGen, CurveEd25519, 1'b0, 3);
    wait_idle(40000, "Edwards key");
    check(key_meta[3].valid && key_meta[3].curve == CurveEd25519, "slot 3 bound to edwards25519");
    submit(1, OpEcdh, CurveEd25519, 1'b1, 3);
    submit(1, OpEcdh, CurveP256, 1'b1, 3, .forced(StatusKeyPolicy));
    submit(1, OpEcdsaSign, CurveP256, 1'b1, 3, .forced(StatusKeyPolicy));
    submit(1, OpKeyLoad, CurveEd25519, 1'b0, 4);
    wait_idle(40000, "Edwards slot");
    check(key_meta[4].valid && key_meta[4].curve == CurveEd25519, "slot 4 bound to edwards25519");
    submit(1, OpEcdh, CurveP224, 1'b1, 4, .forced(StatusKeyPolicy));
    submit(1, OpEcdh, CurveEd25519, 1'b1, 4);
    submit(1, OpEcdh, CurveLoaded, 1'b1, 4, .forced(StatusKeyPolicy), .table_field(2));
    wait_idle(40000, "Edwards slot readers");
    check_records("Edwards slots");
    check_all_seen("Edwards slots");

    check(staged_checks > 50, $sformatf("%0d staged banks checked", staged_checks));
`ifdef IPK_SCHED_REAL_UNITS
    check(key_write_denied == 0, "every key write and commit of a reserved writer accepted");
`endif
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

  initial begin
    #20ms;
    $display("FAIL timeout");
    $display("%0d passed, %0d failed", checks - errors, errors + 1);
    $finish;
  end

endmodule
