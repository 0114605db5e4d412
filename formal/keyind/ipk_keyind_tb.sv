// Secret jobs on loaded two-word curves through the key-independence miter, with its
// assertions on
module ipk_keyind_tb;
  import ipk_pkg::*;
  import ipk_keyind_pkg::*;

  import "DPI-C" function int kt_curve(input string name);
  import "DPI-C" function longint kt_value_word(
    input int sel,
    input int index
  );
  import "DPI-C" function void kt_new_scalar();
  import "DPI-C" function longint kt_scalar_word(input int index);
  import "DPI-C" function longint kt_random_word();

  localparam int unsigned JobTimeout = 400_000;
  localparam int unsigned Words = 2;
  localparam int unsigned DigestBits = 128;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Public
  logic stage_wr_valid;
  logic stage_wr_bank;
  stage_addr_t stage_wr_addr;
  logic dispatch_valid;
  dispatch_cmd_t dispatch;
  logic done_ready;
  logic release_valid;
  logic release_bank;
  logic rng_valid;

  // Secret
  word_t stage_data[2];
  word_t key_data[2];
  word_t rng_data[2];

  control_t control_a;
  control_t control_b;

  int passed;
  int failed;
  int mismatches;
  int rows;
  int cycles;

  ipk_keyind_miter u_miter (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stage_wr_valid_i(stage_wr_valid),
      .stage_wr_bank_i (stage_wr_bank),
      .stage_wr_addr_i (stage_wr_addr),
      .stage_rd_valid_i(1'b0),
      .stage_rd_i      ('0),
      .dispatch_valid_i(dispatch_valid),
      .dispatch_i      (dispatch),
      .kill_valid_i    (1'b0),
      .kill_i          ('0),
      .done_ready_i    (done_ready),
      .release_valid_i (release_valid),
      .release_bank_i  (release_bank),
      .key_req_ready_i (1'b1),
      .key_rsp_valid_i (1'b0),
      .key_denied_i    (1'b0),
      .key_stale_i     (1'b0),
      .rng_valid_i     (rng_valid),
      .entropy_fail_i  (1'b0),
      .stage_data_a_i  (stage_data[0]),
      .stage_data_b_i  (stage_data[1]),
      .key_data_a_i    (key_data[0]),
      .key_data_b_i    (key_data[1]),
      .rng_data_a_i    (rng_data[0]),
      .rng_data_b_i    (rng_data[1]),
      .control_a_o     (control_a),
      .control_b_o     (control_b)
  );

  // Own random and key words in every cycle, and the entropy port's valid at random
  always @(negedge clk) begin
    for (int c = 0; c < 2; c++) begin
      rng_data[c] = word_t'(kt_random_word());
      key_data[c] = word_t'(kt_random_word());
    end
    rng_valid = ($urandom_range(3) != 0);
  end

  // Trace comparison and multiplier rows
  always @(posedge clk) begin
    if (rst_n) begin
      if (control_a != control_b) mismatches++;
      if (control_a.row_issue) rows++;
      cycles++;
    end
  end

  // One staged word, the same in both copies or one of its own in each
  task automatic stage_word(input logic bank, input int address, input word_t data_a,
                            input word_t data_b);
    @(negedge clk);
    stage_wr_valid = 1'b1;
    stage_wr_bank  = bank;
    stage_wr_addr  = stage_addr_t'(address);
    stage_data[0]  = data_a;
    stage_data[1]  = data_b;
    #1;
    while (!control_a.stage_wr_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    stage_wr_valid = 1'b0;
  endtask

  // Job word, size word and the curve table of a loaded prime curve
  task automatic stage_job(input logic bank, input job_op_e op);
    stage_job_word_t job_word;
    stage_size_word_t size_word;
    int address;
    job_word = '0;
    job_word.op = op;
    job_word.curve = CurveLoaded;
    job_word.digest_bits = (op == OpEcdsaSign) ? 16'(DigestBits) : '0;
    size_word = '0;
    size_word.words_p = word_count_t'(Words);
    size_word.words_n = word_count_t'(Words);
    size_word.digest_words = (op == OpEcdsaSign) ? word_count_t'(DigestBits / 64) : '0;
    stage_word(bank, int'(StageJobAddr), word_t'(job_word), word_t'(job_word));
    stage_word(bank, int'(StageSizeAddr), word_t'(size_word), word_t'(size_word));
    stage_word(bank, int'(StageCurveAddr), word_t'({Words[3:0], Words[3:0], 8'h00}), word_t'({
               Words[3:0], Words[3:0], 8'h00}));
    address = int'(StageCurveAddr) + 1;
    for (int sel = 0; sel < 6; sel++) begin
      for (int i = 0; i < Words; i++) begin
        stage_word(bank, address, word_t'(kt_value_word(sel, i)), word_t'(kt_value_word(sel, i)));
        address++;
      end
    end
    stage_word(bank, address, word_t'(kt_value_word(6, 0)), word_t'(kt_value_word(6, 0)));
  endtask

  // Public operand words from address on
  task automatic stage_public(input logic bank, inout int address, input int sel);
    for (int i = 0; i < Words; i++) begin
      stage_word(bank, address, word_t'(kt_value_word(sel, i)), word_t'(kt_value_word(sel, i)));
      address++;
    end
  endtask

  // A scalar of its own in each copy
  task automatic stage_scalar(input logic bank, input int address);
    word_t scalar[2][Words];
    for (int c = 0; c < 2; c++) begin
      kt_new_scalar();
      for (int i = 0; i < Words; i++) scalar[c][i] = word_t'(kt_scalar_word(i));
    end
    for (int i = 0; i < Words; i++) stage_word(bank, address + i, scalar[0][i], scalar[1][i]);
  endtask

  // One secret job from staging to release. It passes when it ends with OK, issued multiplier
  // rows, and the traces never differed.
  task automatic run_job(input string curve_name, input job_op_e op, input logic bank);
    int address;
    int waited;
    int start_mismatches;
    int start_rows;
    status_e status;
    start_mismatches = mismatches;
    start_rows = rows;
    stage_job(bank, op);
    address = int'(StageOperandAddr);
    unique case (op)
      OpPointMul, OpEcdh: begin
        stage_public(bank, address, 3);
        stage_public(bank, address, 4);
        stage_scalar(bank, address);
      end
      OpKeyLoad: stage_scalar(bank, address);
      OpEcdsaSign: begin
        for (int i = 0; i < DigestBits / 64; i++) begin
          word_t digest;
          digest = word_t'(kt_random_word());
          stage_word(bank, address, digest, digest);
          address++;
        end
        stage_scalar(bank, address);
      end
      default:   ;
    endcase

    @(negedge clk);
    dispatch_valid = 1'b1;
    dispatch.bank  = bank;
    #1;
    while (!control_a.dispatch_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    dispatch_valid = 1'b0;

    waited = 0;
    while (!control_a.done_valid && waited < JobTimeout) begin
      @(negedge clk);
      waited++;
    end
    status = control_a.done.status;
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
    release_valid = 1'b1;
    release_bank = bank;
    @(negedge clk);
    release_valid = 1'b0;

    if (waited < JobTimeout && status == StatusOk && rows > start_rows
        && mismatches == start_mismatches) begin
      passed++;
      $display("%s %s: OK after %0d cycles, %0d rows", curve_name, op.name(), waited,
               rows - start_rows);
    end else begin
      failed++;
      $display("%s %s: status %s after %0d cycles, %0d rows, %0d cycles with differing traces",
               curve_name, op.name(), status.name(), waited, rows - start_rows,
               mismatches - start_mismatches);
    end
  endtask

  initial begin
    string curves[2];
    job_op_e ops[5];
    int job;
    passed = 0;
    failed = 0;
    mismatches = 0;
    rows = 0;
    cycles = 0;
    stage_wr_valid = 1'b0;
    stage_wr_bank = 1'b0;
    stage_wr_addr = '0;
    stage_data = '{default: '0};
    dispatch_valid = 1'b0;
    dispatch = '0;
    done_ready = 1'b0;
    release_valid = 1'b0;
    release_bank = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Both banks are cleared after reset, and a released bank again before its next job
    curves = '{"secp128r1", "secp128r2"};
    ops = '{OpPointMul, OpEcdh, OpKeyGen, OpKeyLoad, OpEcdsaSign};
    job = 0;
    foreach (curves[c]) begin
      if (kt_curve(curves[c]) != Words) $fatal(1, "%s is not a two-word curve", curves[c]);
      foreach (ops[o]) begin
        while (!control_a.bank_free[job%2]) @(negedge clk);
        run_job(curves[c], ops[o], logic'(job % 2));
        job++;
      end
    end

    $finish;
  end

  // Verdict after the simulator's own finish message
  final begin
    $display("%0d passed, %0d failed", passed, failed);
  end

endmodule
