// Secret routines on the real sequencer, register file, multiplier, ALU and scalar register:
// blinded prime ladder, affine conversion and ECDSA signing against OpenSSL
module tb_secret;
  import ipk_pkg::*;

  import "DPI-C" function int sc_curve(
    input string name,
    output int words_p,
    output int words_n,
    output int a_minus_3,
    output int binary
  );
  import "DPI-C" function void sc_curve_poly(
    output int m,
    output int k1,
    output int k2,
    output int k3,
    output int pentanomial
  );
  import "DPI-C" function longint sc_modulus_word(
    input int sel,
    input int index
  );
  import "DPI-C" function int sc_bits(input int sel);
  import "DPI-C" function void sc_constant(
    input int index,
    output bit [767:0] value
  );
  import "DPI-C" function longint sc_random_word();
  import "DPI-C" function void sc_new_case(
    input int use_generator,
    input int kind
  );
  import "DPI-C" function void sc_operand(
    input int sel,
    output bit [767:0] value
  );
  import "DPI-C" function int sc_check_point(
    input bit [767:0] x,
    input bit [767:0] y
  );
  import "DPI-C" function int sc_check_r(input bit [767:0] r);
  import "DPI-C" function int sc_check_s(
    input bit [767:0] r,
    input bit [767:0] s
  );

  localparam longint CallTimeout = 2_000_000;
  localparam rf_addr_t RegX1 = 5'd6;
  localparam rf_addr_t RegY1 = 5'd7;
  localparam rf_addr_t RegZ1 = 5'd8;
  localparam rf_addr_t RegX2 = 5'd9;
  localparam rf_addr_t RegS0 = 5'd28;
  localparam rf_addr_t RegS1 = 5'd29;
  localparam rf_addr_t RegS2 = 5'd30;
  localparam rf_addr_t RegS3 = 5'd31;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Sequencer
  logic call_valid;
  logic call_ready;
  seq_call_t call;
  curve_mode_t curve_mode;
  logic job_secret;
  logic busy;
  logic done;
  logic fault;
  scalar_req_t scalar_req;
  scalar_rsp_t scalar_rsp;
  logic host_rd_valid;
  rf_rd_req_t host_rd;
  chunk_t host_rd_data;
  logic host_wr_valid;
  rf_wr_t host_wr;
  logic rf_rd_valid[2];
  rf_rd_req_t rf_rd_req[2];
  chunk_t rf_rd_data[2];
  logic rf_wr_valid[2];
  rf_wr_t rf_wr[2];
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
  logic alu_flags_valid;
  alu_flags_t alu_flags;

  // Curve set-up bus
  logic cfg_valid;
  cfg_wr_t cfg;
  logic mul_cfg_busy;
  logic alu_cfg_busy;

  // Scalar register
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
  logic row_issue;
  logic row_dummy;

  ipk_seq u_seq (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .call_valid_i   (call_valid),
      .call_ready_o   (call_ready),
      .call_i         (call),
      .curve_mode_i   (curve_mode),
      .job_secret_i   (job_secret),
      .abort_i        (1'b0),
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
      .rf_rd0_valid_o (rf_rd_valid[0]),
      .rf_rd0_o       (rf_rd_req[0]),
      .rf_rd0_data_i  (rf_rd_data[0]),
      .rf_rd1_valid_o (rf_rd_valid[1]),
      .rf_rd1_o       (rf_rd_req[1]),
      .rf_rd1_data_i  (rf_rd_data[1]),
      .rf_wr0_valid_o (rf_wr_valid[0]),
      .rf_wr0_o       (rf_wr[0]),
      .rf_wr1_valid_o (rf_wr_valid[1]),
      .rf_wr1_o       (rf_wr[1]),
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
      .zeroize_i  (1'b0),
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
      .zeroize_i    (1'b0)
  );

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
      .scalar_rsp_o   (scalar_rsp)
  );

  // Random words, always offered
  always @(negedge clk) begin
    rand_valid <= rst_n;
    rand_word.data <= word_t'(sc_random_word());
  end

  // Multiplier busy in every cycle of a secret call
  int idle_rows;

  always @(posedge clk) begin
    if (rst_n && mul_secret && !row_issue) idle_rows <= idle_rows + 1;
  end

  logic unused;
  assign unused = ^{alu_flags_valid, alu_flags, row_dummy, scalar_parity_error, scalar_range_invalid,
                    busy, rand_ready};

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

  task automatic write_register(input rf_addr_t index, input bit [767:0] value);
    for (int c = 0; c < MaxChunks; c++) begin
      host_wr_valid = 1'b1;
      host_wr.addr = index;
      host_wr.chunk = chunk_index_t'(c);
      host_wr.word_enable = '1;
      host_wr.data = value[c*ChunkBits+:ChunkBits];
      @(negedge clk);
    end
    host_wr_valid = 1'b0;
  endtask

  task automatic read_register(input rf_addr_t index, output bit [767:0] value);
    value = '0;
    for (int c = 0; c < MaxChunks; c++) begin
      host_rd_valid = 1'b1;
      host_rd.addr  = index;
      host_rd.chunk = chunk_index_t'(c);
      @(negedge clk);
      host_rd_valid = 1'b0;
      @(negedge clk);
      value[c*ChunkBits+:ChunkBits] = host_rd_data;
    end
  endtask

  // Chunks above the word count are never written by the units
  function automatic bit [767:0] keep_words(input bit [767:0] value, input word_count_t words);
    bit [767:0] mask;
    mask = '0;
    for (int w = 0; w < 12; w++) begin
      if (w < int'(words)) mask[w*WordBits+:WordBits] = '1;
    end
    return value & mask;
  endfunction

  task automatic write_operand(input rf_addr_t index, input int sel);
    bit [767:0] value;
    sc_operand(sel, value);
    write_register(index, value);
  endtask

  // Curve set-up of the multiplier, the ALU and the scalar register, and the constants r0 to r5
  task automatic set_curve(input string name, output bit a_minus_3);
    // The DPI returns int, of which only the low bits are field widths
    /* verilator lint_off UNUSEDSIGNAL */
    int words_p;
    int words_n;
    int short_formulas;
    int binary;
    int m;
    int k1;
    int k2;
    int k3;
    int pentanomial;
    /* verilator lint_on UNUSEDSIGNAL */
    bit [767:0] value;
    if (sc_curve(name, words_p, words_n, short_formulas, binary) == 0) begin
      $fatal(1, "no curve %s", name);
    end
    sc_curve_poly(m, k1, k2, k3, pentanomial);
    a_minus_3 = (short_formulas != 0);
    curve_mode = '0;
    curve_mode.field_mode = (binary != 0) ? FieldBinaryFast : FieldPrime;
    curve_mode.words_p = word_count_t'(words_p);
    curve_mode.words_n = word_count_t'(words_n);
    curve_mode.m = degree_t'(m);
    curve_mode.k1 = degree_t'(k1);
    curve_mode.k2 = degree_t'(k2);
    curve_mode.k3 = degree_t'(k3);
    curve_mode.pentanomial = (pentanomial != 0);
    @(negedge clk);
    cfg_valid = 1'b1;
    cfg.sel   = CfgMode;
    cfg.index = '0;
    cfg.data  = word_t'(curve_mode);
    @(negedge clk);
    for (int i = 0; i < MaxWords; i++) begin
      cfg.sel   = CfgModP;
      cfg.index = word_count_t'(i);
      cfg.data  = word_t'(sc_modulus_word(0, i));
      @(negedge clk);
    end
    for (int i = 0; i < MaxWords; i++) begin
      cfg.sel   = CfgModN;
      cfg.index = word_count_t'(i);
      cfg.data  = (i < words_n) ? word_t'(sc_modulus_word(1, i)) : '0;
      @(negedge clk);
    end
    cfg.sel   = CfgSeed;
    cfg.index = '0;
    cfg.data  = 64'h0123_4567_89ab_cdef;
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
    for (int i = 0; i < 6; i++) begin
      sc_constant(i, value);
      write_register(rf_addr_t'(i), value);
    end
  endtask

  // Call a routine and wait for its done. Returns the cycles from acceptance to done.
  task automatic run_call(input seq_routine_e routine, input bit secret, input loop_count_t bound,
                          input logic [CallFlagBits-1:0] flags, output longint cycles);
    call.routine = routine;
    call.secret  = secret;
    call.bound   = bound;
    call.flags   = flags;
    while (!call_ready) @(negedge clk);
    call_valid = 1'b1;
    @(negedge clk);
    call_valid = 1'b0;
    cycles = 0;
    while (!done && !fault && cycles < CallTimeout) begin
      @(negedge clk);
      cycles++;
    end
    if (!done) $fatal(1, "%s did not finish (fault %0d)", routine.name(), fault);
    @(negedge clk);
  endtask

  // Blinding preparation and the load of k in two shares, k XOR m and m
  task automatic load_scalar(input int words_n);
    bit [767:0] k_value;
    sc_operand(0, k_value);
    @(negedge clk);
    load_valid = 1'b1;
    load_cofactor = 1'b1;
    load_chunk = '0;
    load_data = chunk_t'(sc_modulus_word(2, 0));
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
      for (int w = 0; w < ChunkWords; w++)
      load_mask[w*WordBits+:WordBits] = word_t'(sc_random_word());
      load_data = k_value[c*ChunkBits+:ChunkBits] ^ load_mask;
      @(negedge clk);
    end
    load_valid = 1'b0;
    load_mask  = '0;
    @(negedge clk);
    while (blind_busy) @(negedge clk);
  endtask

  // One signing case: k G (or k P), affine, r and s
  task automatic sign_case(input string curve_name, input int use_generator, input int kind,
                           output longint ladder_cycles, output longint sign_cycles,
                           output int slot_count);
    bit a_minus_3;
    bit binary;
    longint cycles;
    bit [767:0] value;
    bit [767:0] x_value;
    bit [767:0] y_value;
    bit [767:0] r_value;
    bit [767:0] s_value;
    bit [767:0] k_value;
    bit [767:0] beta_value;
    string what;
    what = $sformatf("%s case %0d/%0d", curve_name, use_generator, kind);

    // ipk_proto raises the job's secret flag at the job word, before the curve set-up, and
    // holds it until the next job starts, which here is secret too
    job_secret = 1'b1;
    set_curve(curve_name, a_minus_3);
    binary = (curve_mode.field_mode != FieldPrime);
    sc_new_case(use_generator, kind);
    load_scalar(int'(curve_mode.words_n));
    slot_count = int'(slots);

    write_operand(RegX1, 5);
    write_operand(RegY1, 6);
    write_operand(RegZ1, 4);
    write_operand(RegS0, 0);
    write_operand(RegS1, 2);
    idle_rows = 0;
    run_call(binary ? RtLadderBinary : RtLadderPrime, 1'b1, loop_count_t'(slot_count), {
             3'b000, a_minus_3}, ladder_cycles);
    check(idle_rows == 0, $sformatf(
          "%s: multiplier busy in every ladder cycle (%0d idle)", what, idle_rows));
    read_register(RegS0, value);
    sc_operand(0, k_value);
    check(value == k_value, $sformatf("%s: s0 kept by the ladder", what));
    read_register(RegS1, value);
    sc_operand(2, beta_value);
    check(value == beta_value, $sformatf("%s: s1 kept by the ladder", what));

    // Affine k P, by the y-recovery on a binary curve, which keeps no s register
    if (binary) begin
      run_call(RtYRecovery, 1'b1, loop_count_t'((sc_bits(0) + 3) / 4), '0, cycles);
      write_operand(RegS0, 0);
      write_operand(RegS1, 2);
    end else begin
      run_call(RtAffineP, 1'b1, loop_count_t'((sc_bits(0) + 3) / 4), '0, cycles);
      run_call(RtFromMontP, 1'b0, '0, '0, cycles);
    end
    check(cycles > 0, $sformatf("%s: affine conversion finished", what));
    read_register(RegX1, x_value);
    read_register(RegY1, y_value);
    check(sc_check_point(x_value, y_value) == 1, $sformatf("%s: k P against OpenSSL", what));
    read_register(RegZ1, value);
    check(keep_words(value, curve_mode.words_p) == 768'd1, $sformatf(
          "%s: z1 = 1 after the affine conversion", what));

    run_call(RtSignR, 1'b0, '0, '0, cycles);
    read_register(RegX2, r_value);
    check(sc_check_r(r_value) == 1, $sformatf("%s: r = x mod n", what));

    write_operand(RegS2, 3);
    write_operand(RegS3, 1);
    run_call(RtSignS, 1'b1, loop_count_t'((sc_bits(1) + 3) / 4), '0, sign_cycles);
    read_register(RegS0, s_value);
    // Only R = k G makes (r, s) a signature, so a case with another P checks the formula
    check(sc_check_s(r_value, s_value) == (use_generator != 0 ? 3 : 1), $sformatf(
          "%s: s against k^-1 (e + r d) and OpenSSL's verification", what));
    read_register(RegS1, value);
    check(keep_words(value, curve_mode.words_n) == '0, $sformatf("%s: beta cleared", what));
    read_register(RegS3, value);
    check(keep_words(value, curve_mode.words_n) == '0, $sformatf("%s: beta d cleared", what));
  endtask

  initial begin
    longint ladder_cycles[4];
    longint sign_cycles[4];
    int slot_counts[4];
    int expected_slots[4];
    string curves[4];

    passed = 0;
    failed = 0;
    call_valid = 1'b0;
    call = '0;
    curve_mode = '0;
    job_secret = 1'b0;
    host_rd_valid = 1'b0;
    host_rd = '0;
    host_wr_valid = 1'b0;
    host_wr = '0;
    cfg_valid = 1'b0;
    cfg = '0;
    load_valid = 1'b0;
    load_cofactor = 1'b0;
    load_chunk = '0;
    load_data = '0;
    load_mask = '0;
    blind_start = 1'b0;
    idle_rows = 0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (30) @(negedge clk);

    // Slot counts from the specification's table. Cases: random k with P = G, e of all ones
    // with a random P, k = n - 1, and k = 1 with a random P, or on a binary curve a random P
    // with a component of order two. P-224 and B-283 run the first and the last case only, to
    // keep the test short.
    curves = '{"prime256v1", "secp224r1", "sect233r1", "sect283r1"};
    expected_slots = '{448, 416, 426, 539};
    for (int c = 0; c < 4; c++) begin
      int kinds[4];
      int generators[4];
      int cases;
      cases = (c % 2 == 0) ? 4 : 2;
      generators = '{1, 0, 1, 0};
      kinds = '{0, 1, 2, (c < 2) ? 3 : 4};
      if (cases == 2) begin
        generators[1] = generators[3];
        kinds[1] = kinds[3];
      end
      for (int i = 0; i < cases; i++) begin
        sign_case(curves[c], generators[i], kinds[i], ladder_cycles[i], sign_cycles[i],
                  slot_counts[i]);
      end
      for (int i = 0; i < cases; i++) begin
        check(slot_counts[i] == expected_slots[c], $sformatf(
              "%s: %0d ladder slots, the specification gives %0d",
              curves[c],
              slot_counts[i],
              expected_slots[c]
              ));
        check(ladder_cycles[i] == ladder_cycles[0] && sign_cycles[i] == sign_cycles[0], $sformatf(
              "%s: case %0d takes %0d ladder and %0d signing cycles, case 0 %0d and %0d",
              curves[c],
              i,
              ladder_cycles[i],
              sign_cycles[i],
              ladder_cycles[0],
              sign_cycles[0]
              ));
      end
      $display("%s: ladder %0d cycles for %0d slots, RtSignS %0d cycles", curves[c],
               ladder_cycles[0], slot_counts[0], sign_cycles[0]);
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
