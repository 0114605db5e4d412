// Random secrets through the key-independence miter, with its assertion on
module ipk_keyind_tb;
  import ipk_pkg::*;
  import ipk_keyind_pkg::*;

  localparam int unsigned Cases = 8;
  localparam int unsigned CallTimeout = 200_000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Public
  logic cfg_valid;
  cfg_wr_t cfg;
  logic call_valid;
  seq_call_t call;
  logic host_wr_valid;
  rf_wr_t host_wr;
  logic load_valid;
  logic load_public;
  logic load_cofactor;
  logic [ScalarChunkBits-1:0] load_chunk;
  chunk_t load_public_data;
  logic blind_start;
  logic rand_valid;

  // Secret
  chunk_t host_data[2];
  chunk_t load_data[2];
  chunk_t load_mask[2];
  rng_rsp_t rand_word[2];

  control_t control_a;
  control_t control_b;

  int passed;
  int failed;
  int mismatches;
  int rows;
  int elapsed;
  int first_slot;

  ipk_keyind_miter u_miter (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_valid_i         (cfg_valid),
      .cfg_i               (cfg),
      .call_valid_i        (call_valid),
      .call_i              (call),
      .seq_abort_i         (1'b0),
      .host_rd_valid_i     (1'b0),
      .host_rd_i           ('0),
      .host_wr_valid_i     (host_wr_valid),
      .host_wr_i           (host_wr),
      .chk_clear_i         (1'b0),
      .check_valid_i       (1'b0),
      .check_i             ('0),
      .check_close_i       (1'b0),
      .fail_valid_i        (1'b0),
      .fail_status_i       (status_e'('0)),
      .proto_parity_error_i(1'b0),
      .zeroize_i           (1'b0),
      .mul_zeroize_i       (1'b0),
      .scalar_clear_i      (1'b0),
      .load_valid_i        (load_valid),
      .load_public_i       (load_public),
      .load_bank_i         (1'b0),
      .load_cofactor_i     (load_cofactor),
      .load_chunk_i        (load_chunk),
      .load_public_data_i  (load_public_data),
      .blind_start_i       (blind_start),
      .rand_valid_i        (rand_valid),
      .host_data_a_i       (host_data[0]),
      .host_data_b_i       (host_data[1]),
      .load_data_a_i       (load_data[0]),
      .load_data_b_i       (load_data[1]),
      .load_mask_a_i       (load_mask[0]),
      .load_mask_b_i       (load_mask[1]),
      .rand_a_i            (rand_word[0]),
      .rand_b_i            (rand_word[1]),
      .control_a_o         (control_a),
      .control_b_o         (control_b)
  );

  function automatic word_t random_word();
    return {$urandom(), $urandom()};
  endfunction

  function automatic chunk_t random_chunk();
    return {random_word(), random_word(), random_word(), random_word()};
  endfunction

  // Fresh secrets in every cycle, and the entropy port's valid at random
  always @(negedge clk) begin
    for (int c = 0; c < 2; c++) begin
      host_data[c] = random_chunk();
      load_data[c] = random_chunk();
      load_mask[c] = random_chunk();
      rand_word[c].data = random_word();
    end
    rand_valid = ($urandom_range(3) != 0);
  end

  // Trace comparison and multiplier rows
  always @(posedge clk) begin
    if (rst_n) begin
      if (control_a != control_b) mismatches++;
      if (control_a.row_issue) rows++;
      elapsed++;
      if (first_slot < 0 && control_a.running && call.bound >= 2
          && control_a.counters[0] == call.bound - 2) begin
        first_slot = elapsed;
      end
    end
  end

  // Two-word curve with public moduli drawn at random
  task automatic set_curve(input bit binary);
    curve_mode_t mode;
    mode = '0;
    mode.field_mode = binary ? FieldBinaryFast : FieldPrime;
    mode.words_p = 4'd2;
    mode.words_n = 4'd2;
    if (binary) begin
      mode.m  = degree_t'($urandom_range(128, 100));
      mode.k1 = degree_t'($urandom_range(30, 1));
    end
    @(negedge clk);
    cfg_valid = 1'b1;
    cfg.sel = CfgMode;
    cfg.index = '0;
    cfg.data = word_t'(mode);
    @(negedge clk);
    for (int i = 0; i < MaxWords; i++) begin
      cfg.sel = CfgModP;
      cfg.index = word_count_t'(i);
      cfg.data = '0;
      if (i == 0) cfg.data = random_word() | 64'd1;
      if (i == 1) cfg.data = random_word() | 64'h8000_0000_0000_0000;
      if (binary && i == 0) cfg.data = 64'd1 | (64'd1 << mode.k1);
      if (binary && i == 1) cfg.data = 64'd1 << (mode.m - 64);
      @(negedge clk);
    end
    for (int i = 0; i < MaxWords; i++) begin
      cfg.sel = CfgModN;
      cfg.index = word_count_t'(i);
      cfg.data = '0;
      if (i == 0) cfg.data = random_word() | 64'd1;
      if (i == 1) cfg.data = random_word() | 64'h4000_0000_0000_0000;
      @(negedge clk);
    end
    cfg.sel = CfgSeed;
    cfg.index = '0;
    cfg.data = random_word();
    @(negedge clk);
    cfg.sel = CfgStart;
    cfg.data = '0;
    @(negedge clk);
    cfg_valid = 1'b0;
    @(negedge clk);
    while (control_a.mul_cfg_busy || control_a.alu_cfg_busy) @(negedge clk);
  endtask

  // Every register gets a different secret in each copy
  task automatic fill_registers();
    for (int r = 0; r < IpkCfg.rf_entries; r++) begin
      host_wr_valid = 1'b1;
      host_wr = '0;
      host_wr.addr = rf_addr_t'(r);
      host_wr.word_enable = '1;
      @(negedge clk);
    end
    host_wr_valid = 1'b0;
  endtask

  // Cofactor, blinding preparation and the masked load of k
  task automatic load_scalar();
    @(negedge clk);
    load_valid = 1'b1;
    load_public = 1'b1;
    load_cofactor = 1'b1;
    load_chunk = '0;
    load_public_data = chunk_t'($urandom_range(4, 1));
    @(negedge clk);
    load_valid = 1'b0;
    load_public = 1'b0;
    load_cofactor = 1'b0;
    blind_start = 1'b1;
    @(negedge clk);
    blind_start = 1'b0;
    while (control_a.blind_busy) @(negedge clk);
    load_valid = 1'b1;
    load_chunk = '0;
    @(negedge clk);
    load_valid = 1'b0;
    @(negedge clk);
    while (control_a.blind_busy) @(negedge clk);
  endtask

  // One secret call. It passes when it ends without a fault and the traces never differed.
  task automatic run_call(input seq_routine_e routine, input loop_count_t bound,
                          input logic [CallFlagBits-1:0] flags, input bit expect_rows);
    int cycles;
    int differing;
    mismatches = 0;
    rows = 0;
    call = '0;
    call.routine = routine;
    call.secret = 1'b1;
    call.bound = bound;
    call.flags = flags;
    while (!control_a.call_ready) @(negedge clk);
    call_valid = 1'b1;
    elapsed = 0;
    first_slot = -1;
    @(negedge clk);
    call_valid = 1'b0;
    cycles = 0;
    while (!control_a.done && !control_a.fault && cycles < CallTimeout) begin
      @(negedge clk);
      cycles++;
    end
    differing = mismatches;
    if (control_a.done && !control_a.fault && mismatches == 0 && (rows > 0 || !expect_rows)) begin
      passed++;
      $display("%s with bound %0d: %0d cycles, %0d rows, first slot done %0d cycles after the call",
               routine.name(), bound, cycles, rows, first_slot);
    end else begin
      failed++;
      $display("FAIL %s: done %0d fault %0d, %0d cycles, %0d differing cycles, %0d rows",
               routine.name(), control_a.done, control_a.fault, cycles, differing, rows);
    end
    @(negedge clk);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cfg_valid = 1'b0;
    cfg = '0;
    call_valid = 1'b0;
    call = '0;
    host_wr_valid = 1'b0;
    host_wr = '0;
    load_valid = 1'b0;
    load_public = 1'b0;
    load_cofactor = 1'b0;
    load_chunk = '0;
    load_public_data = '0;
    blind_start = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (10) @(negedge clk);

    for (int c = 0; c < Cases; c++) begin
      bit binary;
      binary = c[0];
      set_curve(binary);
      fill_registers();
      load_scalar();
      if (binary) begin
        run_call(RtLadderBinary, loop_count_t'($urandom_range(6, 2)), '0, 1'b1);
        run_call(RtYRecovery, loop_count_t'(32), '0, 1'b0);
      end else begin
        run_call(RtLadderPrime, loop_count_t'($urandom_range(4, 2)), {3'b000, c[1]}, 1'b1);
        run_call(RtAffineP, loop_count_t'(32), '0, 1'b0);
        run_call(RtSignR, '0, '0, 1'b0);
        run_call(RtSignS, loop_count_t'(32), '0, 1'b0);
      end
    end

    $finish;
  end

  // Verdict after the simulator's own finish message
  final begin
    $display("%0d passed, %0d failed", passed, failed);
  end

endmodule
