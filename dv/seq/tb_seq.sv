// Sequencer testbench: routines on model units against OpenSSL, scoreboard, parity and trace checks
module tb_seq;
  import ipk_pkg::*;

  import "DPI-C" function int tb_curve(
    input string name,
    output int words_p,
    output int words_n,
    output int binary
  );
  import "DPI-C" function void tb_curve_poly(
    output int m,
    output int k1,
    output int k2,
    output int k3,
    output int pentanomial
  );
  import "DPI-C" function longint tb_modulus_word(
    input int sel,
    input int index
  );
  import "DPI-C" function int tb_case(input string kind);
  import "DPI-C" function void tb_reshare(input int seed);
  import "DPI-C" function int tb_next_call(output int bound);
  import "DPI-C" function void tb_relambda();
  import "DPI-C" function void tb_call_params(
    output int secret,
    output int bound,
    output int flags
  );
  import "DPI-C" function void tb_get_input(
    input int index,
    output bit [767:0] value
  );
  import "DPI-C" function void tb_put_output(
    input int index,
    input bit [767:0] value
  );
  import "DPI-C" function int tb_check();
  import "DPI-C" function void tb_put_flags(input int flags);
  import "DPI-C" function void tb_scalar(
    input  int mode,
    input  int index,
    output int share0,
    output int share1,
    output int public_bits
  );

  localparam int unsigned Registers = IpkCfg.rf_entries;
  localparam longint CaseTimeout = 4_000_000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Stimulus
  logic call_valid;
  seq_call_t call;
  curve_mode_t curve_mode;
  logic job_secret;
  logic abort;
  logic host_rd_valid;
  rf_rd_req_t host_rd;
  logic host_wr_valid;
  rf_wr_t host_wr;
  int mul_latency;
  int mul_spacing;
  longint call_cycle;

  // Connections
  logic call_ready;
  logic busy;
  logic done;
  logic fault;
  scalar_req_t scalar_req;
  scalar_rsp_t scalar_rsp;
  chunk_t host_rd_data;
  logic rd0_valid;
  rf_rd_req_t rd0;
  chunk_t rd0_data;
  logic rd1_valid;
  rf_rd_req_t rd1;
  chunk_t rd1_data;
  logic wr0_valid;
  rf_wr_t wr0;
  logic wr1_valid;
  rf_wr_t wr1;
  logic mul_req_valid;
  logic mul_req_ready;
  mul_req_t mul_req;
  logic mul_rsp_valid;
  mul_rsp_t mul_rsp;
  logic mul_secret;
  logic alu_req_valid;
  logic alu_req_ready;
  alu_req_t alu_req;
  logic alu_rsp_valid;
  alu_rsp_t alu_rsp;
  logic mul_accept_last;
  logic alu_accept_last;
  logic alu_flags_valid;
  alu_flags_t alu_flags;

  // Compare results of the current call, for the DPI checker
  always @(posedge clk) begin
    if (rst_n && alu_flags_valid) begin
      tb_put_flags(int'(alu_flags));
    end
  end

  assign mul_accept_last = mul_req_valid && mul_req_ready && mul_req.last;
  assign alu_accept_last = alu_req_valid && alu_req_ready && alu_req.last;

  ipk_seq dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .call_valid_i   (call_valid),
      .call_ready_o   (call_ready),
      .call_i         (call),
      .curve_mode_i   (curve_mode),
      .job_secret_i   (job_secret),
      .abort_i        (abort),
      .busy_o         (busy),
      .done_o         (done),
      .fault_o        (fault),
      .scalar_req_o   (scalar_req),
      .scalar_rsp_i   (scalar_rsp),
      .host_rd_valid_i(host_rd_valid),
      .host_rd_i      (host_rd),
      .host_rd_data_o (host_rd_data),
      .host_wr_valid_i(host_wr_valid),
      .host_wr_i      (host_wr),
      .rf_rd0_valid_o (rd0_valid),
      .rf_rd0_o       (rd0),
      .rf_rd0_data_i  (rd0_data),
      .rf_rd1_valid_o (rd1_valid),
      .rf_rd1_o       (rd1),
      .rf_rd1_data_i  (rd1_data),
      .rf_wr0_valid_o (wr0_valid),
      .rf_wr0_o       (wr0),
      .rf_wr1_valid_o (wr1_valid),
      .rf_wr1_o       (wr1),
      .mul_req_valid_o(mul_req_valid),
      .mul_req_ready_i(mul_req_ready),
      .mul_req_o      (mul_req),
      .mul_rsp_valid_i(mul_rsp_valid),
      .mul_rsp_i      (mul_rsp),
      .mul_secret_o   (mul_secret),
      .alu_req_valid_o(alu_req_valid),
      .alu_req_ready_i(alu_req_ready),
      .alu_req_o      (alu_req),
      .alu_rsp_valid_i(alu_rsp_valid),
      .alu_rsp_i      (alu_rsp)
  );

`ifdef SEQ_REAL_UNITS
  // Real register file, multiplier and ALU
  logic cfg_valid;
  cfg_wr_t cfg;
  logic mul_cfg_busy;
  logic alu_cfg_busy;
  logic rf_rd_valid[2];
  rf_rd_req_t rf_rd_req[2];
  chunk_t rf_rd_data[2];
  logic rf_wr_valid[2];
  rf_wr_t rf_wr[2];
  logic unused_unit_outputs;

  assign rf_rd_valid[0] = rd0_valid;
  assign rf_rd_valid[1] = rd1_valid;
  assign rf_rd_req[0] = rd0;
  assign rf_rd_req[1] = rd1;
  assign rd0_data = rf_rd_data[0];
  assign rd1_data = rf_rd_data[1];
  assign rf_wr_valid[0] = wr0_valid;
  assign rf_wr_valid[1] = wr1_valid;
  assign rf_wr[0] = wr0;
  assign rf_wr[1] = wr1;

  ipk_rf u_rf (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .zeroize_i (1'b0),
      .rd_valid_i(rf_rd_valid),
      .rd_req_i  (rf_rd_req),
      .rd_data_o (rf_rd_data),
      .wr_valid_i(rf_wr_valid),
      .wr_i      (rf_wr)
  );

  logic row_issue;
  logic row_dummy;

  ipk_mul u_mul (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .cfg_valid_i(cfg_valid),
      .cfg_i      (cfg),
      .cfg_busy_o (mul_cfg_busy),
      .req_valid_i(mul_req_valid),
      .req_ready_o(mul_req_ready),
      .req_i      (mul_req),
      .rsp_valid_o(mul_rsp_valid),
      .rsp_o      (mul_rsp),
      .secret_i   (mul_secret),
      .zeroize_i  (abort),
      .row_issue_o(row_issue),
      .row_dummy_o(row_dummy)
  );

  ipk_alu u_alu (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cfg_valid_i  (cfg_valid),
      .cfg_i        (cfg),
      .cfg_busy_o   (alu_cfg_busy),
      .req_valid_i  (alu_req_valid),
      .req_ready_o  (alu_req_ready),
      .req_i        (alu_req),
      .rsp_valid_o  (alu_rsp_valid),
      .rsp_o        (alu_rsp),
      .flags_valid_o(alu_flags_valid),
      .flags_o      (alu_flags),
      .zeroize_i    (abort)
  );

  // Shadow check of every real unit result against the DPI arithmetic, to tell a unit's
  // error from a microcode error
  import "DPI-C" function void tb_mul(
    input int mod_sel,
    input bit [767:0] a,
    input bit [767:0] b,
    output bit [767:0] out
  );
  import "DPI-C" function void tb_alu(
    input int op,
    input int mod_sel,
    input int select,
    input bit [767:0] a,
    input bit [767:0] b,
    output bit [767:0] out,
    output bit [767:0] out2
  );

  bit [767:0] shadow_mul_a;
  bit [767:0] shadow_mul_b;
  bit [767:0] shadow_alu_a;
  bit [767:0] shadow_alu_b;
  bit [767:0] shadow_expect[Registers];
  string shadow_what[Registers];
  bit [767:0] shadow_mul_got;
  bit [767:0] shadow_alu_got;
  int shadow_errors;

  always @(posedge clk) begin
    if (rst_n && mul_req_valid && mul_req_ready) begin
      shadow_mul_a[mul_req.chunk*ChunkBits+:ChunkBits] = mul_req.a;
      shadow_mul_b[mul_req.chunk*ChunkBits+:ChunkBits] = mul_req.b;
      if (mul_req.last) begin
        bit [767:0] a;
        bit [767:0] b;
        a = shadow_mul_a;
        b = shadow_mul_b;
        for (int c = int'(mul_req.chunk) + 1; c < 3; c++) begin
          a[c*ChunkBits+:ChunkBits] = '0;
          b[c*ChunkBits+:ChunkBits] = '0;
        end
        tb_mul(int'(mul_req.mod_sel), a, b, shadow_expect[mul_req.dst]);
        shadow_what[mul_req.dst] =
            $sformatf("product (mod %0d) of %h and %h", mul_req.mod_sel, a, b);
      end
    end
    if (rst_n && alu_req_valid && alu_req_ready) begin
      shadow_alu_a[alu_req.chunk*ChunkBits+:ChunkBits] = alu_req.a;
      shadow_alu_b[alu_req.chunk*ChunkBits+:ChunkBits] = alu_req.b;
      if (alu_req.last && alu_req.op != AluCmp) begin
        bit [767:0] a;
        bit [767:0] b;
        bit [767:0] out2;
        a = shadow_alu_a;
        b = shadow_alu_b;
        for (int c = int'(alu_req.chunk) + 1; c < 3; c++) begin
          a[c*ChunkBits+:ChunkBits] = '0;
          b[c*ChunkBits+:ChunkBits] = '0;
        end
        tb_alu(int'(alu_req.op), int'(alu_req.mod_sel), int'(alu_req.share0 ^ alu_req.share1), a, b,
               shadow_expect[alu_req.dst], out2);
        shadow_what[alu_req.dst] =
            $sformatf("ALU op %0d (mod %0d) of %h and %h", alu_req.op, alu_req.mod_sel, a, b);
        if (alu_req.op == AluSwap) begin
          shadow_expect[alu_req.dst2] = out2;
          shadow_what[alu_req.dst2]   = shadow_what[alu_req.dst];
        end
      end
    end
    if (rst_n && mul_rsp_valid) begin
      shadow_mul_got[mul_rsp.chunk*ChunkBits+:ChunkBits] = mul_rsp.data;
      if (mul_rsp.last) begin
        for (int c = int'(mul_rsp.chunk) + 1; c < 3; c++)
        shadow_mul_got[c*ChunkBits+:ChunkBits] = '0;
        if (shadow_mul_got != shadow_expect[mul_rsp.dst] && shadow_errors < 3) begin
          shadow_errors++;
          $display("unit error: r%0d = %h from %s, expected %h", mul_rsp.dst, shadow_mul_got,
                   shadow_what[mul_rsp.dst], shadow_expect[mul_rsp.dst]);
        end
      end
    end
    if (rst_n && alu_rsp_valid) begin
      shadow_alu_got[alu_rsp.chunk*ChunkBits+:ChunkBits] = alu_rsp.data;
      if (alu_rsp.last) begin
        for (int c = int'(alu_rsp.chunk) + 1; c < 3; c++)
        shadow_alu_got[c*ChunkBits+:ChunkBits] = '0;
        if (shadow_alu_got != shadow_expect[alu_rsp.dst] && shadow_errors < 3) begin
          shadow_errors++;
          $display("unit error: r%0d = %h from %s, expected %h", alu_rsp.dst, shadow_alu_got,
                   shadow_what[alu_rsp.dst], shadow_expect[alu_rsp.dst]);
        end
      end
    end
  end

  // Rows of secret calls: a row in every cycle, real or dummy
  longint secret_idle_rows;
  longint secret_dummy_rows;

  always @(posedge clk) begin
    if (rst_n && mul_secret && !row_issue) secret_idle_rows++;
    if (rst_n && mul_secret && row_dummy) secret_dummy_rows++;
  end

  assign unused_unit_outputs = ^{row_issue, row_dummy, mul_latency, mul_spacing, call_cycle};
`else
  tb_seq_rf u_rf (
      .clk_i      (clk),
      .rd0_valid_i(rd0_valid),
      .rd0_i      (rd0),
      .rd0_data_o (rd0_data),
      .rd1_valid_i(rd1_valid),
      .rd1_i      (rd1),
      .rd1_data_o (rd1_data),
      .wr0_valid_i(wr0_valid),
      .wr0_i      (wr0),
      .wr1_valid_i(wr1_valid),
      .wr1_i      (wr1)
  );

  tb_seq_mul u_mul (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .latency_i  (mul_latency),
      .spacing_i  (mul_spacing),
      .req_valid_i(mul_req_valid),
      .req_ready_o(mul_req_ready),
      .req_i      (mul_req),
      .rsp_valid_o(mul_rsp_valid),
      .rsp_o      (mul_rsp)
  );

  tb_seq_alu u_alu (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .call_cycle_i (call_cycle),
      .req_valid_i  (alu_req_valid),
      .req_ready_o  (alu_req_ready),
      .req_i        (alu_req),
      .rsp_valid_o  (alu_rsp_valid),
      .rsp_o        (alu_rsp),
      .flags_valid_o(alu_flags_valid),
      .flags_o      (alu_flags)
  );

`endif

  // Scalar register model, one cycle latency
  scalar_rsp_t model_rsp;

  always_ff @(posedge clk) begin
    int share0;
    int share1;
    int public_bits;
    tb_scalar(int'(scalar_req.mode), int'(scalar_req.index), share0, share1, public_bits);
    model_rsp.share0 <= share0[0];
    model_rsp.share1 <= share1[0];
    model_rsp.public_bits <= public_bits[WindowBits-1:0];
  end

`ifdef SEQ_EDWARDS
  // The real scalar register, for ladder runs on a blinded scalar loaded as two shares
  import "DPI-C" function longint tb_random_word();
  import "DPI-C" function longint tb_key_word(input int index);
  import "DPI-C" function longint tb_cofactor();

  logic use_real_scalar;
  scalar_rsp_t real_rsp;
  logic load_valid;
  logic load_cofactor;
  logic [ScalarChunkBits-1:0] load_chunk;
  chunk_t load_data;
  chunk_t load_mask;
  logic blind_start;
  logic rand_valid;
  logic rand_ready;
  rng_rsp_t rand_word;
  logic blind_busy;
  loop_count_t slots;
  logic scalar_parity_error;
  logic scalar_range_invalid;

  ipk_proto_scalar u_scalar (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (1'b0),
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
      .load_valid_i   (load_valid),
      .load_public_i  (1'b0),
      .load_bank_i    (1'b0),
      .load_cofactor_i(load_cofactor),
      .load_chunk_i   (load_chunk),
      .load_data_i    (load_data),
      .load_mask_i    (load_mask),
      .blind_start_i  (blind_start),
      .rand_valid_i   (rand_valid),
      .rand_ready_o   (rand_ready),
      .rand_i         (rand_word),
      .blind_busy_o   (blind_busy),
      .slots_o        (slots),
      .parity_error_o (scalar_parity_error),
      .range_invalid_o(scalar_range_invalid),
      .scalar_req_i   (scalar_req),
      .scalar_rsp_o   (real_rsp)
  );

  always @(negedge clk) begin
    rand_valid <= rst_n;
    rand_word.data <= word_t'(tb_random_word());
  end

  assign scalar_rsp = use_real_scalar ? real_rsp : model_rsp;
`else
  assign scalar_rsp = model_rsp;
`endif

  // Check counters
  int passed;
  int failed;

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  // Independent hazard monitor: a register is pending from the unit's acceptance of
  // its last operand chunk until the unit returns its last result chunk
  logic [Registers-1:0] pending;
  int hazard_errors;
  int stall_cycles;
  logic expect_secret;
  int secret_errors;
  longint issue_after_fault;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
    end else begin
      logic [Registers-1:0] next;
      next = pending;
      if (mul_rsp_valid && mul_rsp.last) next[mul_rsp.dst] = 1'b0;
      if (alu_rsp_valid && alu_rsp.last) next[alu_rsp.dst] = 1'b0;
      if (mul_accept_last) next[mul_req.dst] = 1'b1;
      if (alu_accept_last && alu_req.op != AluCmp) next[alu_req.dst] = 1'b1;
      if (alu_accept_last && alu_req.op == AluSwap) next[alu_req.dst2] = 1'b1;
      // Units are zeroized with an abort, and what they held never returns
      pending <= abort ? '0 : next;
    end
  end

  always @(posedge clk) begin
    if (rst_n && busy) begin
      if (rd0_valid && pending[rd0.addr]) begin
        hazard_errors++;
        $display("hazard: read of r%0d while its result is pending", rd0.addr);
      end
      if (rd1_valid && pending[rd1.addr]) begin
        hazard_errors++;
        $display("hazard: read of r%0d while its result is pending", rd1.addr);
      end
      if (mul_req_valid && mul_req_ready && mul_req.chunk == '0 && pending[mul_req.dst]) begin
        hazard_errors++;
        $display("hazard: product into r%0d while it is pending", mul_req.dst);
      end
      if (alu_req_valid && alu_req_ready && alu_req.chunk == '0 && alu_req.op != AluCmp
          && pending[alu_req.dst]) begin
        hazard_errors++;
        $display("hazard: ALU result into r%0d while it is pending", alu_req.dst);
      end
      if (!rd0_valid && !rd1_valid && !mul_req_valid && !alu_req_valid) begin
        stall_cycles++;
      end
      if (mul_secret != expect_secret) begin
        secret_errors++;
      end
      if (fault && ((mul_req_valid && mul_req_ready) || (alu_req_valid && alu_req_ready))) begin
        issue_after_fault++;
      end
    end
    if (rst_n && !busy && mul_secret) begin
      secret_errors++;
    end
  end

  // Read-port rule of the ladders: neither read port reads a select result right after one of
  // the select's inputs, or an input right after the result, while the result is in its register
  logic sel_live[Registers];
  rf_addr_t sel_input_a[Registers];
  rf_addr_t sel_input_b[Registers];
  rf_addr_t port_last[2];
  logic port_seen[2];
  int port_rule_errors;

  function automatic bit port_pair_leaks(rf_addr_t previous, rf_addr_t current);
    if (previous == current) return 1'b0;
    if (sel_live[current] && (previous == sel_input_a[current] || previous == sel_input_b[current]))
      return 1'b1;
    if (sel_live[previous] && (current == sel_input_a[previous] || current == sel_input_b[previous]))
      return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (call_valid && call_ready) begin
      for (int r = 0; r < Registers; r++) sel_live[r] = 1'b0;
      port_seen = '{1'b0, 1'b0};
    end else if (rst_n && busy) begin
      rf_addr_t current[2];
      logic valid[2];
      current = '{rd0.addr, rd1.addr};
      valid   = '{rd0_valid, rd1_valid};
      for (int p = 0; p < 2; p++) begin
        if (valid[p]) begin
          bit leak;
          leak = port_seen[p] && port_pair_leaks(port_last[p], current[p]);
          if (leak && port_rule_errors < 5) begin
            $display("port %0d reads r%0d after r%0d, a select and its input", p, current[p],
                     port_last[p]);
          end
          if (leak) port_rule_errors++;
          port_last[p] = current[p];
          port_seen[p] = 1'b1;
        end
      end
      if (dut.beat_go && dut.has_dst) begin
        for (int r = 0; r < Registers; r++) begin
          if (sel_live[r] && (sel_input_a[r] == dut.ui.dst || sel_input_b[r] == dut.ui.dst)) begin
            sel_live[r] = 1'b0;
          end
        end
        sel_live[dut.ui.dst] = dut.ui.opcode.name() == "OpcSel";
        sel_input_a[dut.ui.dst] = dut.ui.a;
        sel_input_b[dut.ui.dst] = dut.ui.b;
      end
    end
  end

  // Control trace hash over every cycle of a call, and of the first call of a chained case
  longint unsigned trace_hash;
  longint trace_cycles;
  longint unsigned first_hash;
  longint first_cycles;

  function automatic longint unsigned fnv(longint unsigned hash, logic [255:0] value);
    for (int i = 0; i < 32; i++) begin
      hash = (hash ^ longint'(value[i*8+:8])) * 64'h100000001b3;
    end
    return hash;
  endfunction

  always @(posedge clk) begin
    call_cycle <= call_cycle + 1;
    if (call_valid && call_ready) begin
      call_cycle   <= 0;
      trace_hash   <= 64'hcbf29ce484222325;
      trace_cycles <= 0;
    end else if (busy) begin
      trace_cycles <= trace_cycles + 1;
      trace_hash <= fnv(
          trace_hash,
          256'({
            dut.pc_q,
            rd0_valid,
            rd0,
            rd1_valid,
            rd1,
            wr0_valid,
            wr0.addr,
            wr0.chunk,
            wr0.word_enable,
            wr1_valid,
            wr1.addr,
            wr1.chunk,
            wr1.word_enable,
            mul_req_valid,
            mul_req_ready,
            mul_req.dst,
            mul_req.chunk,
            mul_req.last,
            mul_req.mod_sel,
            alu_req_valid,
            alu_req_ready,
            alu_req.op,
            alu_req.dst,
            alu_req.dst2,
            alu_req.chunk,
            alu_req.last,
            scalar_req,
            mul_secret,
            done,
            fault
          })
      );
    end
  end

  // Host access to the register file while idle
  task automatic write_register(input int index, input bit [767:0] value);
    for (int c = 0; c < MaxChunks; c++) begin
      host_wr_valid = 1'b1;
      host_wr.addr = rf_addr_t'(index);
      host_wr.chunk = chunk_index_t'(c);
      host_wr.word_enable = '1;
      host_wr.data = value[c*ChunkBits+:ChunkBits];
      @(negedge clk);
    end
    host_wr_valid = 1'b0;
  endtask

  task automatic read_register(input int index, output bit [767:0] value);
    value = '0;
    for (int c = 0; c < MaxChunks; c++) begin
      host_rd_valid = 1'b1;
      host_rd.addr  = rf_addr_t'(index);
      host_rd.chunk = chunk_index_t'(c);
      @(negedge clk);
      host_rd_valid = 1'b0;
      @(negedge clk);
      value[c*ChunkBits+:ChunkBits] = host_rd_data;
    end
  endtask

  task automatic set_curve(input string name);
    int words_p;
    int words_n;
    int binary;
    if (tb_curve(name, words_p, words_n, binary) == 0) begin
      $fatal(1, "curve %s unknown to OpenSSL", name);
    end
    curve_mode = '0;
    curve_mode.field_mode = binary ? FieldBinaryFast : FieldPrime;
    curve_mode.words_p = word_count_t'(words_p);
    curve_mode.words_n = word_count_t'(words_n);
    mul_latency = 14 + 4 * ((words_p + 3) / 4);
    mul_spacing = 8 * ((words_p + 3) / 4);
`ifdef SEQ_REAL_UNITS
    configure_units(words_p, words_n);
`endif
  endtask

`ifdef SEQ_REAL_UNITS
  // Curve set-up of the multiplier and the ALU
  task automatic configure_units(input int words_p, input int words_n);
    int m;
    int k1;
    int k2;
    int k3;
    int pentanomial;
    tb_curve_poly(m, k1, k2, k3, pentanomial);
    curve_mode.m = degree_t'(m);
    curve_mode.k1 = degree_t'(k1);
    curve_mode.k2 = degree_t'(k2);
    curve_mode.k3 = degree_t'(k3);
    curve_mode.pentanomial = pentanomial[0];
    @(negedge clk);
    cfg_valid = 1'b1;
    cfg.sel   = CfgMode;
    cfg.index = '0;
    cfg.data  = word_t'(curve_mode);
    @(negedge clk);
    for (int i = 0; i < MaxWords; i++) begin
      cfg.sel   = CfgModP;
      cfg.index = word_count_t'(i);
      cfg.data  = (i < words_p || curve_mode.field_mode != FieldPrime) ? tb_modulus_word(0, i) : '0;
      @(negedge clk);
    end
    for (int i = 0; i < MaxWords; i++) begin
      cfg.sel   = CfgModN;
      cfg.index = word_count_t'(i);
      cfg.data  = tb_modulus_word(1, i);
      @(negedge clk);
    end
    cfg.sel   = CfgSeed;
    cfg.index = '0;
    cfg.data  = 64'h5eed_0000_0000_0001;
    @(negedge clk);
    cfg.sel  = CfgStart;
    cfg.data = '0;
    @(negedge clk);
    cfg_valid = 1'b0;
    @(negedge clk);
    for (int waited = 0; mul_cfg_busy || alu_cfg_busy; waited++) begin
      if (waited > 10_000) $fatal(1, "set-up busy never dropped");
      @(negedge clk);
    end
  endtask
`endif

  // Load the case's inputs, call, wait and collect. Returns 0 on time-out or fault.
  task automatic run_call(input int routine, input int secret, input int bound, input int flags,
                          output bit finished);
    longint waited;
    expect_secret = secret[0];
    call.routine = seq_routine_e'(routine);
    call.secret = secret[0];
    call.bound = loop_count_t'(bound);
    call.flags = flags[CallFlagBits-1:0];
    @(negedge clk);
    waited   = 0;
    finished = 1'b0;
    while (!call_ready && waited < 10_000) begin
      @(negedge clk);
      waited++;
    end
    if (!call_ready) $fatal(1, "sequencer never ready for a call");
    call_valid = 1'b1;
    @(negedge clk);
    call_valid = 1'b0;
    waited = 0;
    while (waited < CaseTimeout) begin
      @(negedge clk);
      waited++;
      if (done) begin
        finished = 1'b1;
        break;
      end
      if (fault) break;
    end
  endtask

  task automatic run_case(input string kind, output bit finished);
    int routine;
    int secret;
    int bound;
    int flags;
    bit [767:0] value;
    routine = tb_case(kind);
    if (routine < 0) $fatal(1, "unknown case %s", kind);
    tb_call_params(secret, bound, flags);
    for (int r = 0; r < Registers; r++) begin
      tb_get_input(r, value);
      write_register(r, value);
    end
    run_call(routine, secret, bound, flags, finished);
    first_hash = trace_hash;
    first_cycles = trace_cycles;
    routine = tb_next_call(bound);
    if (finished && routine >= 0) run_call(routine, secret, bound, flags, finished);
  endtask

  task automatic collect();
    bit [767:0] value;
    for (int r = 0; r < Registers; r++) begin
      read_register(r, value);
      tb_put_output(r, value);
    end
  endtask

  task automatic test_case(input string curve_name, input string kind);
    bit finished;
    int errors;
    set_curve(curve_name);
    run_case(kind, finished);
    check(finished, $sformatf("%s on %s finished", kind, curve_name));
    if (finished) begin
      collect();
      errors = tb_check();
      check(errors == 0, $sformatf("%s on %s result", kind, curve_name));
      $display("%-16s %-16s %8d cycles", kind, curve_name, trace_cycles);
    end
  endtask

  task automatic drain_and_abort();
    repeat (200) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
  endtask

  // Flip one control bit during a call. The fault must come and every unit request stop.
  task automatic inject(input int target);
    bit finished;
    int routine;
    int secret;
    int bound;
    int flags;
    bit [767:0] value;
    int done_seen;
    set_curve("prime256v1");
    routine = tb_case("selftest");
    tb_call_params(secret, bound, flags);
    for (int r = 0; r < Registers; r++) begin
      tb_get_input(r, value);
      write_register(r, value);
    end
    call.routine = seq_routine_e'(routine);
    call.secret = 1'b1;
    call.bound = loop_count_t'(bound);
    call.flags = '0;
    expect_secret = 1'b1;
    call_valid = 1'b1;
    @(negedge clk);
    call_valid = 1'b0;
    repeat (150) @(negedge clk);
    issue_after_fault = 0;
    @(negedge clk);
    case (target)
      0: begin
        logic [UcodeAddrBits-1:0] flipped;
        flipped = dut.pc_q ^ 10'h004;
        force dut.pc_q = flipped;
      end
      1: begin
        loop_count_t flipped;
        flipped = dut.counter_q[0] ^ 10'h002;
        force dut.counter_q[0] = flipped;
      end
      2: begin
        logic [UcodeAddrBits-1:0] flipped;
        flipped = dut.stack_q[0] ^ 10'h001;
        force dut.stack_q[0] = flipped;
      end
      3: begin
        logic [$bits(dut.call_q)-1:0] flipped;
        flipped = dut.call_q ^ 1;
        force dut.call_q = flipped;
      end
      default: begin
        logic [$bits(dut.stack_ptr_q)-1:0] flipped;
        flipped = dut.stack_ptr_q ^ 1;
        force dut.stack_ptr_q = flipped;
      end
    endcase
    @(negedge clk);
    @(negedge clk);
    case (target)
      0: release dut.pc_q;
      1: release dut.counter_q[0];
      2: release dut.stack_q[0];
      3: release dut.call_q;
      default: release dut.stack_ptr_q;
    endcase
    @(negedge clk);
    check(fault, $sformatf("parity fault %0d raised", target));
    done_seen = 0;
    repeat (300) begin
      @(negedge clk);
      if (done) done_seen++;
    end
    // Only the beat already offered to a unit when the fault came may still be taken
    check(issue_after_fault <= 1 && done_seen == 0 && fault && busy, $sformatf(
          "parity fault %0d stops issue (%0d beats taken after it)", target, issue_after_fault));
    drain_and_abort();
    check(!fault && !busy, $sformatf("abort clears parity fault %0d", target));
    test_case("prime256v1", "mulp");
  endtask

  // Two secret runs must leave the same control trace
  task automatic trace_pair(input string curve_name);
    bit finished;
    longint unsigned hash_first;
    longint cycles_first;
    int errors;
    set_curve(curve_name);
    run_case("selftest", finished);
    hash_first   = trace_hash;
    cycles_first = trace_cycles;
    collect();
    errors = tb_check();
    check(finished && errors == 0, "trace run 1 result");

    // same key, new shares, same data
    tb_reshare(7);
    run_case_keep(finished);
    collect();
    errors = tb_check();
    check(finished && errors == 0, "trace run 2 result");
    check(trace_hash == hash_first && trace_cycles == cycles_first, $sformatf(
          "trace equal for new shares (%0d and %0d cycles)", cycles_first, trace_cycles));

    // new key, new data
    run_case("selftest", finished);
    collect();
    errors = tb_check();
    check(finished && errors == 0, "trace run 3 result");
    check(trace_hash == hash_first && trace_cycles == cycles_first, $sformatf(
          "trace equal for a new key (%0d and %0d cycles)", cycles_first, trace_cycles));
  endtask

  // A routine run in secret mode on two random inputs must leave the same control trace
  task automatic trace_secret(input string curve_name, input string kind,
                              input string second_kind = "");
    bit finished;
    longint unsigned hash_first;
    longint cycles_first;
    int errors;
    set_curve(curve_name);
    for (int run = 0; run < 2; run++) begin
      int routine;
      int secret;
      int bound;
      int flags;
      bit [767:0] value;
      routine = tb_case((run == 1 && second_kind != "") ? second_kind : kind);
      tb_call_params(secret, bound, flags);
      for (int r = 0; r < Registers; r++) begin
        tb_get_input(r, value);
        write_register(r, value);
      end
      run_call(routine, 1, bound, flags, finished);
      collect();
      errors = tb_check();
      check(finished && errors == 0, $sformatf("secret %s run %0d result", kind, run));
      if (run == 0) begin
        hash_first   = trace_hash;
        cycles_first = trace_cycles;
      end
    end
    check(
        trace_hash == hash_first && trace_cycles == cycles_first, $sformatf(
        "secret %s trace equal on new inputs (%0d and %0d cycles)", kind, cycles_first, trace_cycles
        ));
  endtask

  // Abort in the middle of a call with products in flight
  task automatic abort_mid_call();
    int routine;
    int secret;
    int bound;
    int flags;
    bit [767:0] value;
    set_curve("prime256v1");
    routine = tb_case("joint");
    tb_call_params(secret, bound, flags);
    for (int r = 0; r < Registers; r++) begin
      tb_get_input(r, value);
      write_register(r, value);
    end
    call.routine = seq_routine_e'(routine);
    call.secret = 1'b0;
    call.bound = loop_count_t'(bound);
    call.flags = flags[CallFlagBits-1:0];
    expect_secret = 1'b0;
    call_valid = 1'b1;
    @(negedge clk);
    call_valid = 1'b0;
    repeat (537) @(negedge clk);
    check(busy, "call still running before the abort");
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    check(!busy && !fault && call_ready, "abort returns to idle at once");
    repeat (100) @(negedge clk);
    test_case("prime256v1", "mulp");
    test_case("prime256v1", "add");
  endtask

  // A lead bit on anything but a MUL faults. The issue register is forced to an XOR
  // with even parity, with and without the bit.
  task automatic lead_misuse(input bit lead);
    int routine;
    int secret;
    int bound;
    int flags;
    logic [47:0] word;
    set_curve("prime256v1");
    routine = tb_case("selftest");
    tb_call_params(secret, bound, flags);
    call.routine = seq_routine_e'(routine);
    call.secret = 1'b1;
    call.bound = loop_count_t'(bound);
    call.flags = '0;
    expect_secret = 1'b1;
    call_valid = 1'b1;
    @(negedge clk);
    call_valid = 1'b0;
    repeat (150) @(negedge clk);
    word = 48'(5) << 42 | 48'(12) << 36 | 48'(12) << 31 | 48'(12) << 26 | 48'(lead) << 19;
    word[47] = ^word[46:0];
    check(!fault && busy, $sformatf("call running before the XOR with lead %0d", lead));
    force dut.ir_q = word;
    @(negedge clk);
    release dut.ir_q;
    @(negedge clk);
    check(fault == lead, $sformatf("XOR with lead %0d %s", lead, lead ? "faults" : "runs"));
    drain_and_abort();
    check(!fault && !busy, $sformatf("abort after the XOR with lead %0d", lead));
    test_case("prime256v1", "mulp");
  endtask

  // A secret call of a routine that branches on public bits must fault
  task automatic misuse();
    bit finished;
    int routine;
    int secret;
    int bound;
    int flags;
    set_curve("prime256v1");
    routine = tb_case("joint");
    tb_call_params(secret, bound, flags);
    run_call(routine, 1, bound, flags, finished);
    check(!finished && fault, "public branch in a secret call faults");
    drain_and_abort();
  endtask

  // A host write of zero sets the register's zero flag only while no secret job runs
  task automatic job_flags();
    write_register(1, '0);
    check(dut.zero[1], "zero flag set by a host write of zero");
    job_secret = 1'b1;
    @(negedge clk);
    check(dut.zero == '0, "zero flags cleared by the job's secret flag");
    write_register(2, '0);
    check(dut.zero == '0, "no zero flag from a host write in a secret job");
    job_secret = 1'b0;
    write_register(2, '0);
    check(dut.zero[2], "zero flag set by a host write after the secret job");
  endtask

  // A branch on a register value in a secret call must fault
  task automatic misuse_value();
    bit finished;
    int routine;
    int secret;
    int bound;
    int flags;
    bit [767:0] value;
    set_curve("sect233r1");
    routine = tb_case("bjoint");
    tb_call_params(secret, bound, flags);
    for (int r = 0; r < Registers; r++) begin
      tb_get_input(r, value);
      write_register(r, value);
    end
    run_call(routine, 1, bound, flags, finished);
    check(!finished && fault, "value branch in a secret call faults");
    drain_and_abort();
  endtask

  task automatic run_case_keep(output bit finished);
    int secret;
    int bound;
    int flags;
    bit [767:0] value;
    tb_call_params(secret, bound, flags);
    for (int r = 0; r < Registers; r++) begin
      tb_get_input(r, value);
      write_register(r, value);
    end
    run_call(63, secret, bound, flags, finished);
  endtask

  // Ladder and y-recovery in secret mode: both calls must leave the same trace for every key
  task automatic trace_chain(input string curve_name, input string kind, input string second_kind);
    bit finished;
    longint unsigned hashes[2][2];
    longint cycles[2][2];
    int errors;
    set_curve(curve_name);
    for (int run = 0; run < 2; run++) begin
      run_case(run == 0 ? kind : second_kind, finished);
      collect();
      errors = tb_check();
      check(finished && errors == 0, $sformatf(
            "secret %s on %s result", run == 0 ? kind : second_kind, curve_name));
      hashes[run][0] = first_hash;
      cycles[run][0] = first_cycles;
      hashes[run][1] = trace_hash;
      cycles[run][1] = trace_cycles;
    end
    check(hashes[0][0] == hashes[1][0] && cycles[0][0] == cycles[1][0], $sformatf(
          "ladder trace equal for %s and %s (%0d and %0d cycles)",
          kind,
          second_kind,
          cycles[0][0],
          cycles[1][0]
          ));
    check(hashes[0][1] == hashes[1][1] && cycles[0][1] == cycles[1][1], $sformatf(
          "y-recovery trace equal for %s and %s (%0d and %0d cycles)",
          kind,
          second_kind,
          cycles[0][1],
          cycles[1][1]
          ));
  endtask

  // The same key and point with a fresh lambda: same x, new Z, same trace
  task automatic relambda(input string curve_name);
    bit finished;
    int errors;
    int routine;
    int secret;
    int bound;
    int flags;
    longint unsigned hash_first;
    bit [767:0] value;
    set_curve(curve_name);
    run_case("bladder", finished);
    hash_first = trace_hash;
    collect();
    errors = tb_check();
    check(finished && errors == 0, $sformatf("ladder on %s before a new lambda", curve_name));
    tb_relambda();
    routine = int'(RtLadderBinary);
    tb_call_params(secret, bound, flags);
    for (int r = 0; r < Registers; r++) begin
      tb_get_input(r, value);
      write_register(r, value);
    end
    run_call(routine, secret, bound, flags, finished);
    collect();
    errors = tb_check();
    check(finished && errors == 0, $sformatf(
          "ladder on %s with a new lambda: same x, new Z", curve_name));
    check(trace_hash == hash_first, $sformatf(
          "ladder trace on %s equal for a new lambda", curve_name));
  endtask

`ifdef SEQ_SLOT
  `include "tb_seq_slot.svh"
`elsif SEQ_EDWARDS
  `include "tb_seq_slot.svh"

  // Slot figures and the cycle log of one slot of a secret Edwards ladder
  // Blinding preparation and the load of k as k XOR m and m, as ipk_proto does it
  task automatic load_real_scalar(input int words_n);
    @(negedge clk);
    load_valid = 1'b1;
    load_cofactor = 1'b1;
    load_chunk = '0;
    load_data = chunk_t'(tb_cofactor());
    @(negedge clk);
    load_valid = 1'b0;
    load_cofactor = 1'b0;
    blind_start = 1'b1;
    @(negedge clk);
    blind_start = 1'b0;
    while (blind_busy) @(negedge clk);
    for (int c = 0; c < (words_n + 3) / 4; c++) begin
      load_valid = 1'b1;
      load_chunk = ScalarChunkBits'(c);
      for (int w = 0; w < ChunkWords; w++) begin
        load_mask[w*WordBits+:WordBits] = word_t'(tb_random_word());
        load_data[w*WordBits+:WordBits] = word_t'(tb_key_word(c * ChunkWords + w)) ^
            load_mask[w*WordBits+:WordBits];
      end
      @(negedge clk);
    end
    load_valid = 1'b0;
    load_mask  = '0;
    @(negedge clk);
    while (blind_busy) @(negedge clk);
  endtask

  // Secret ladders on the real scalar register: k P for two keys, equal traces, the slot count
  task automatic real_scalar_ladders(input string curve_name, input int expected_slots);
    longint unsigned hashes[2];
    longint cycles[2];
    set_curve(curve_name);
    for (int run = 0; run < 2; run++) begin
      int secret;
      int bound;
      int flags;
      int errors;
      bit finished;
      bit [767:0] value;
      void'(tb_case(run == 0 ? "eladder" : "eladder_last"));
      tb_call_params(secret, bound, flags);
      load_real_scalar(int'(curve_mode.words_n));
      check(!scalar_range_invalid && int'(slots) == expected_slots, $sformatf(
            "%s: k accepted, %0d slots (expected %0d)", curve_name, slots, expected_slots));
      for (int r = 0; r < Registers; r++) begin
        tb_get_input(r, value);
        write_register(r, value);
      end
      use_real_scalar = 1'b1;
      run_call(int'(RtLadderEdwards), 1, int'(slots), flags, finished);
      use_real_scalar = 1'b0;
      collect();
      errors = tb_check();
      check(finished && errors == 0, $sformatf(
            "%s: k P from the blinded ladder, run %0d (%0d cycles)", curve_name, run, trace_cycles
            ));
      hashes[run] = trace_hash;
      cycles[run] = trace_cycles;
    end
    check(hashes[0] == hashes[1] && cycles[0] == cycles[1], $sformatf(
          "%s: blinded ladder trace equal for two keys (%0d and %0d cycles)",
          curve_name,
          cycles[0],
          cycles[1]
          ));
  endtask

  task automatic measure_edwards(input string curve_name, input string kind);
    bit finished;
    int errors;
    int slots;
    int secret;
    int flags;
    set_curve(curve_name);
    slot_log = 1'b1;
    run_case(kind, finished);
    slot_log = 1'b0;
    tb_call_params(secret, slots, flags);
    collect();
    errors = tb_check();
    check(finished && errors == 0 && slot_count == slots, $sformatf(
          "%s on %s result, %0d slots of %0d", kind, curve_name, slot_count, slots));
    $display("%s on %s: %0d cycles for %0d slots, %0.2f cycles a slot", kind, curve_name,
             trace_cycles, slots, real'(trace_cycles) / real'(slots));
    $display("%s loop: %0d cycles, slots of %0d to %0d cycles, %0d before and %0d after it", kind,
             slot_last - slot_first, slot_shortest, slot_longest, slot_first,
             trace_cycles - slot_last);
    $display("%s rows: %0d cycles without a row, %0d dummy rows (%0d in the loop), %0d real rows",
             kind, idle_row_cycles, dummy_row_cycles, loop_dummy_last - loop_dummy_first,
             trace_cycles - idle_row_cycles - dummy_row_cycles);
  endtask
`endif

  initial begin
    bit finished;
    passed = 0;
    failed = 0;
    hazard_errors = 0;
    stall_cycles = 0;
    secret_errors = 0;
    issue_after_fault = 0;
    call_valid = 1'b0;
    call = '0;
    abort = 1'b0;
    job_secret = 1'b0;
    host_rd_valid = 1'b0;
    host_rd = '0;
    host_wr_valid = 1'b0;
    host_wr = '0;
    expect_secret = 1'b0;
`ifdef SEQ_REAL_UNITS
    cfg_valid = 1'b0;
    cfg = '0;
    shadow_errors = 0;
`endif
`ifdef SEQ_EDWARDS
    use_real_scalar = 1'b0;
    load_valid = 1'b0;
    load_cofactor = 1'b0;
    load_chunk = '0;
    load_data = '0;
    load_mask = '0;
    blind_start = 1'b0;
`endif
    curve_mode = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    @(negedge clk);

`ifndef SEQ_SLOT
    job_flags();
`endif

`ifdef SEQ_SLOT
    measure_slots("bladder");
`elsif SEQ_EDWARDS
    secret_idle_rows = 0;
    secret_dummy_rows = 0;
    port_rule_errors = 0;
    slot_log = 1'b0;
    measure_edwards("edwards25519", "eladder_blind");
    real_scalar_ladders("edwards25519", 448);
    foreach (edwards_cases[i]) begin
      test_case("edwards25519", edwards_cases[i]);
      test_case("edwards_a2_2w", edwards_cases[i]);
    end
    foreach (edwards_wide_cases[i]) begin
      test_case("edwards_a2_5w", edwards_wide_cases[i]);
    end
    trace_secret("edwards25519", "eladder", "eladder_short");
    trace_secret("edwards25519", "eladder_one", "eladder_last");
    trace_secret("edwards25519", "eladder_blind");
    trace_secret("edwards25519", "ecofactor");
    trace_secret("edwards_a2_2w", "eladder", "eladder_t8");
    trace_secret("edwards25519", "eoncurve", "eoncurve_t8");
    trace_secret("edwards25519", "eidentity_point", "eidentity");
    trace_secret("edwards_a2_2w", "eeuler");
    check(secret_idle_rows == 0, $sformatf(
          "a multiplier row in every cycle of a secret call (%0d idle, %0d dummy)",
          secret_idle_rows,
          secret_dummy_rows
          ));
    check(port_rule_errors == 0, $sformatf(
          "no read port goes between a select input and its result (%0d)", port_rule_errors));
`elsif SEQ_REAL_UNITS
    // A shorter list on the real units, which simulate far slower than the models
    foreach (basic_cases[i]) begin
      test_case("prime256v1", basic_cases[i]);
      test_case("secp521r1", basic_cases[i]);
    end
    test_case("sect233r1", "muln");
    test_case("prime256v1", "selftest");
    test_case("secp384r1", "selftest");
    trace_pair("prime256v1");
    trace_secret("prime256v1", "invn");
    trace_secret("prime256v1", "add");
    inject(0);
    inject(3);
    misuse();
    abort_mid_call();
    foreach (point_cases[i]) begin
      test_case("prime256v1", point_cases[i]);
      test_case("secp256k1", point_cases[i]);
    end
    test_case("secp521r1", "add");
    test_case("secp521r1", "dbl");
    test_case("prime256v1", "invn");
    test_case("prime256v1", "verify_scalars");
    test_case("sect233r1", "verify_scalars");
    test_case("prime256v1", "joint");
    test_case("prime256v1", "joint_zero");
    foreach (check_cases[i]) begin
      test_case("prime256v1", check_cases[i]);
    end
    test_case("prime256v1", "ladder");
    test_case("prime256v1", "ladder_last");
    trace_secret("prime256v1", "ladder");
    test_case("sect233r1", "bladder");
    test_case("sect233r1", "bladder_last");
    test_case("sect283r1", "bladder");
    test_case("sect163r2", "bladder");
    trace_secret("sect233r1", "bladder", "bladder_short");
    test_case("sect233r1", "invb");
    test_case("sect283r1", "invb");
    test_case("sect233r1", "yrec");
    test_case("sect283r1", "yrec");
    test_case("sect233r1", "yrec_last");
    test_case("sect233r1", "bchain_last");
    trace_chain("sect233r1", "bchain", "bchain_last");
    relambda("sect233r1");
    foreach (bverify_cases[i]) begin
      test_case("sect233r1", bverify_cases[i]);
    end
    test_case("sect283r1", "bjoint");
    test_case("sect233k1", "bcompare_high");
    misuse_value();
`else
    // Conversions, products, moves
    foreach (basic_cases[i]) begin
      test_case("prime256v1", basic_cases[i]);
      test_case("secp384r1", basic_cases[i]);
      test_case("secp521r1", basic_cases[i]);
    end
    test_case("sect233r1", "tomontn");
    test_case("sect233r1", "muln");
    test_case("sect283r1", "frommontn");

    // Sequencer features
    test_case("prime256v1", "selftest");
    test_case("prime256v1", "selftest_flag");
    test_case("secp384r1", "selftest");
    trace_pair("prime256v1");
    trace_secret("prime256v1", "invn");
    trace_secret("prime256v1", "invp");
    trace_secret("prime256v1", "add");
    trace_secret("prime256v1", "dbl");
    trace_secret("secp256k1", "add");
    for (int target = 0; target < 5; target++) begin
      inject(target);
    end
    lead_misuse(1'b0);
    lead_misuse(1'b1);
    misuse();
    abort_mid_call();

    // Point formulas
    foreach (point_cases[i]) begin
      test_case("prime256v1", point_cases[i]);
      test_case("secp224r1", point_cases[i]);
      test_case("secp256k1", point_cases[i]);
      test_case("brainpoolP256r1", point_cases[i]);
      test_case("secp521r1", point_cases[i]);
    end

    // Inversion and verification scalars
    test_case("prime256v1", "invp");
    test_case("prime256v1", "invn");
    test_case("secp224r1", "invn");
    test_case("secp384r1", "invp");
    test_case("prime256v1", "verify_scalars");
    test_case("sect233r1", "verify_scalars");

    // Joint multiplication
    test_case("prime256v1", "joint");
    test_case("prime256v1", "joint_same");
    test_case("prime256v1", "joint_zero");
    test_case("secp224r1", "joint");
    test_case("secp256k1", "joint");

    // On-curve check and signature compare
    foreach (check_cases[i]) begin
      test_case("prime256v1", check_cases[i]);
      test_case("secp224r1", check_cases[i]);
      test_case("secp256k1", check_cases[i]);
    end

    // Prime ladder
    foreach (ladder_cases[i]) begin
      test_case("prime256v1", ladder_cases[i]);
      test_case("secp224r1", ladder_cases[i]);
    end
    test_case("secp256k1", "ladder");
    trace_secret("prime256v1", "ladder");
    trace_secret("prime256v1", "ladder", "ladder_short");
    trace_secret("prime256v1", "ladder_one", "ladder_last");

    // Binary ladder
    foreach (bladder_cases[i]) begin
      test_case("sect233r1", bladder_cases[i]);
      test_case("sect283r1", bladder_cases[i]);
    end
    test_case("sect233k1", "bladder");
    test_case("sect163r2", "bladder");
    test_case("sect571r1", "bladder");
    trace_secret("sect233r1", "bladder", "bladder_short");
    trace_secret("sect283r1", "bladder_one", "bladder_last");
    test_case("sect233r1", "invb");
    test_case("sect283r1", "invb");
    test_case("sect163r2", "invb");
    test_case("sect571r1", "invb");
    trace_secret("sect233r1", "invb");
    test_case("sect233r1", "yrec");
    test_case("sect283r1", "yrec");
    test_case("sect163r2", "yrec");
    test_case("sect571r1", "yrec");
    trace_secret("sect233r1", "yrec");
    trace_secret("sect233r1", "yrec", "yrec_last");
    foreach (bchain_cases[i]) begin
      test_case("sect233r1", bchain_cases[i]);
      test_case("sect283r1", bchain_cases[i]);
    end
    test_case("sect163r2", "yrec_last");
    test_case("sect571r1", "yrec_last");
    test_case("sect233k1", "bchain_last");
    test_case("sect571r1", "bchain_last");
    trace_chain("sect233r1", "bchain", "bchain_last");
    trace_chain("sect283r1", "bchain_one", "bchain_last");
    relambda("sect233r1");
    relambda("sect283r1");

    // Binary verification
    foreach (bverify_cases[i]) begin
      test_case("sect233r1", bverify_cases[i]);
      test_case("sect283r1", bverify_cases[i]);
      test_case("sect233k1", bverify_cases[i]);
    end
    test_case("sect163r2", "bjoint");
    test_case("sect571r1", "bjoint");
    test_case("sect571r1", "bcompare_high");
    misuse_value();
`endif

`ifdef SEQ_REAL_UNITS
    check(shadow_errors == 0, $sformatf("unit results equal the DPI arithmetic (%0d)", shadow_errors
          ));
`endif
    check(hazard_errors == 0, $sformatf("no operand hazards (%0d)", hazard_errors));
    // A ladder that meets its slot target need not stall, so the slot build skips this one
`ifndef SEQ_SLOT
    check(stall_cycles > 0, $sformatf("scoreboard stalls seen (%0d cycles)", stall_cycles));
`endif
    check(secret_errors == 0, $sformatf(
          "secret flag held exactly in secret calls (%0d)", secret_errors));
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

  string edwards_cases[] = '{
      "eadd",
      "eadd",
      "eadd_same",
      "eadd_neg",
      "eadd_ident1",
      "eadd_ident2",
      "eadd_t2",
      "eadd_t4",
      "eadd_t8",
      "eadd_mixed",
      "edbl",
      "edbl",
      "edbl_ident",
      "edbl_t2",
      "edbl_t4",
      "edbl_t8",
      "eoncurve",
      "eoncurve_affine",
      "eoncurve_ident",
      "eoncurve_t8",
      "eoncurve_bad",
      "eidentity",
      "eidentity_t2",
      "eidentity_point",
      "ecompare",
      "ecompare_bad",
      "ecompare_t8",
      "ecofcompare",
      "ecofcompare_t8",
      "ecofcompare_bad",
      "eeuler",
      "eeuler_bad_a",
      "eeuler_bad_d",
      "ejoint",
      "ejoint_same",
      "ejoint_zero",
      "ejoint_neg",
      "ejoint_verify",
      "ejoint_verify_cof",
      "eladder",
      "eladder_one",
      "eladder_last",
      "eladder_short",
      "eladder_t8",
      "ecofactor"
  };
  string edwards_wide_cases[] = '{"eadd", "edbl", "eoncurve", "eidentity", "ejoint", "eladder"};
  string basic_cases[] = '{"tomontp", "frommontp", "tomontn", "frommontn", "mulp", "muln", "move"};
  string bladder_cases[] = '{"bladder", "bladder_one", "bladder_last", "bladder_short"};
  string bverify_cases[] = '{
      "bjoint",
      "bjoint_same",
      "bjoint_neg",
      "bjoint_zero",
      "bjoint_dbl",
      "bjoint_cancel",
      "boncurve",
      "boncurve_affine",
      "boncurve_bad",
      "bcompare",
      "bcompare_high",
      "bcompare_bad",
      "bcompare_inf"
  };
  string bchain_cases[] = '{"bchain", "bchain_one", "bchain_last", "bchain_short", "yrec_last"};
  string ladder_cases[] = '{"ladder", "ladder_one", "ladder_last", "ladder_short"};
  string check_cases[] = '{
      "oncurve",
      "oncurve_affine",
      "oncurve_bad",
      "compare",
      "compare_j1",
      "compare_wrap",
      "compare_bad",
      "compare_inf"
  };
  string point_cases[] = '{
      "add",
      "add",
      "add_same",
      "add_neg",
      "add_inf1",
      "add_inf2",
      "dbl",
      "dbl",
      "dbl_inf"
  };

endmodule
