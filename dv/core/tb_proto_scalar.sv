// Scalar register testbench: share loads, bit and ladder reads, public pairs, exponent windows
module tb_proto_scalar;
  import ipk_pkg::*;

  localparam int unsigned Words = 9;
  localparam int unsigned ExponentBits = Words * WordBits;

  logic clk;
  logic rst_n;
  logic clear;
  logic cfg_valid;
  cfg_wr_t cfg;
  logic load_valid;
  logic load_public;
  logic load_bank;
  logic [ScalarChunkBits-1:0] load_chunk;
  chunk_t load_data;
  chunk_t load_mask;
  scalar_req_t request;
  scalar_rsp_t response;

  logic [ScalarBits-1:0] secret;
  logic [ScalarBits-1:0] mask;
  logic [ScalarBits-1:0] public0;
  logic [ScalarBits-1:0] public1;
  logic [ExponentBits-1:0] modulus_p;
  logic [ExponentBits-1:0] modulus_n;
  logic [ExponentBits-1:0] exponent_p;
  logic [ExponentBits-1:0] exponent_n;
  int unsigned passed;
  int unsigned failed;
  int unsigned errors;

  ipk_proto_scalar dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .cfg_valid_i  (cfg_valid),
      .cfg_i        (cfg),
      .load_valid_i (load_valid),
      .load_public_i(load_public),
      .load_bank_i  (load_bank),
      .load_chunk_i (load_chunk),
      .load_data_i  (load_data),
      .load_mask_i  (load_mask),
      .scalar_req_i (request),
      .scalar_rsp_o (response)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic expect_that(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", what);
    end
  endtask

  function automatic logic [ScalarBits-1:0] random_bits();
    logic [ScalarBits-1:0] value;
    for (int i = 0; i < ScalarBits / 32; i++) begin
      value[i*32+:32] = $urandom;
    end
    return value;
  endfunction

  task automatic load(input logic is_public, input logic bank, input logic [ScalarBits-1:0] data,
                      input logic [ScalarBits-1:0] masks);
    for (int c = 0; c < ScalarChunks; c++) begin
      @(negedge clk);
      load_valid  = 1'b1;
      load_public = is_public;
      load_bank   = bank;
      load_chunk  = ScalarChunkBits'(c);
      load_data   = data[c*ChunkBits+:ChunkBits];
      load_mask   = masks[c*ChunkBits+:ChunkBits];
    end
    @(negedge clk);
    load_valid = 1'b0;
  endtask

  task automatic read(input scalar_mode_e mode, input loop_count_t index);
    @(negedge clk);
    request.mode  = mode;
    request.index = index;
    @(negedge clk);
  endtask

  // Words of a modulus go out in ascending order, as in the curve set-up
  task automatic send_modulus(input cfg_sel_e sel, input logic [ExponentBits-1:0] value);
    for (int w = 0; w < Words; w++) begin
      @(negedge clk);
      cfg_valid = 1'b1;
      cfg.sel   = sel;
      cfg.index = word_count_t'(w);
      cfg.data  = value[w*WordBits+:WordBits];
    end
    @(negedge clk);
    cfg_valid = 1'b0;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    clear = 1'b0;
    cfg_valid = 1'b0;
    cfg = '0;
    load_valid = 1'b0;
    load_public = 1'b0;
    load_bank = 1'b0;
    load_chunk = '0;
    load_data = '0;
    load_mask = '0;
    request = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Exponents p - 2 and n - 2, including a modulus whose low word borrows
    for (int round = 0; round < 3; round++) begin
      modulus_p = ExponentBits'(random_bits()) | ExponentBits'(1);
      modulus_n = ExponentBits'(random_bits()) | ExponentBits'(1);
      if (round == 1) begin
        modulus_p[WordBits-1:0]   = 64'd1;
        modulus_n[2*WordBits-1:0] = 128'd1;
      end
      exponent_p = modulus_p - ExponentBits'(2);
      exponent_n = modulus_n - ExponentBits'(2);
      @(negedge clk);
      cfg_valid = 1'b1;
      cfg.sel   = CfgMode;
      cfg.data  = '0;
      @(negedge clk);
      cfg_valid = 1'b0;
      send_modulus(CfgModP, modulus_p);
      send_modulus(CfgModN, modulus_n);
      errors = 0;
      for (int i = 0; i < ExponentBits / WindowBits; i++) begin
        read(ExponentP, loop_count_t'(i));
        if (response.public_bits != exponent_p[i*WindowBits+:WindowBits]) errors++;
        read(ExponentN, loop_count_t'(i));
        if (response.public_bits != exponent_n[i*WindowBits+:WindowBits]) errors++;
      end
      expect_that(errors == 0, $sformatf("exponent windows of p - 2 and n - 2, round %0d", round));
      read(ExponentP, loop_count_t'(ExponentBits / WindowBits));
      expect_that(response.public_bits == '0, "window past the exponent reads zero");
    end

    // Secret scalar in two shares
    for (int round = 0; round < 3; round++) begin
      secret = random_bits();
      mask   = random_bits();
      load(1'b0, 1'b0, secret, mask);
      errors = 0;
      for (int i = 0; i < ScalarBits; i++) begin
        read(ScalarBit, loop_count_t'(i));
        if (response.share0 != mask[i] || (response.share0 ^ response.share1) != secret[i]) begin
          errors++;
        end
        read(ScalarLadder, loop_count_t'(i));
        if ((response.share0 ^ response.share1) !=
            (secret[i] ^ ((i + 1 < ScalarBits) ? secret[i+1] : 1'b0))) begin
          errors++;
        end
        if (response.share0 != (mask[i] ^ ((i + 1 < ScalarBits) ? mask[i+1] : 1'b0))) begin
          errors++;
        end
      end
      expect_that(errors == 0, $sformatf("shares and ladder bits, round %0d", round));
    end

    // Public pair of the joint multiplication
    public0 = random_bits();
    public1 = random_bits();
    load(1'b1, 1'b0, public0, '0);
    load(1'b1, 1'b1, public1, '0);
    errors = 0;
    for (int i = 0; i < ScalarBits; i++) begin
      read(PublicPair, loop_count_t'(i));
      if (response.public_bits != WindowBits'({public1[i], public0[i]})) errors++;
    end
    expect_that(errors == 0, "public pair {u2, u1}");

    // Clear
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear  = 1'b0;
    errors = 0;
    for (int i = 0; i < ScalarBits; i += 37) begin
      read(ScalarBit, loop_count_t'(i));
      if (response.share0 || response.share1) errors++;
    end
    read(ExponentN, loop_count_t'(3));
    if (response.public_bits != '0) errors++;
    expect_that(errors == 0, "clear empties both banks and the exponents");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "scalar register test failed");
    end
    $finish;
  end

endmodule
