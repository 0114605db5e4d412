// Scalar register testbench: shares, blinding, slot counts, ladder bits, public pairs, exponents
module tb_proto_scalar;
  import ipk_pkg::*;

  localparam int unsigned Words = 9;
  localparam int unsigned ExponentBits = Words * WordBits;
  localparam int unsigned WideBits = 2 * ScalarBits;
  localparam int unsigned FreshBits = 5;
  localparam int unsigned FreshSteps = WordBits / FreshBits;

  typedef logic [WideBits-1:0] wide_t;

  logic clk;
  logic rst_n;
  logic clear;
  logic cfg_valid;
  cfg_wr_t cfg;
  logic load_valid;
  logic load_public;
  logic load_bank;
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
  logic parity_error;
  logic range_invalid;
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

  // Random-word source, with optional stalls
  word_t random_queue[$];
  logic random_stalls;
  int unsigned stall_cycles;
  int unsigned busy_cycles;

  ipk_proto_scalar dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .clear_i        (clear),
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
      .load_valid_i   (load_valid),
      .load_public_i  (load_public),
      .load_bank_i    (load_bank),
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
      .parity_error_o (parity_error),
      .range_invalid_o(range_invalid),
      .scalar_req_i   (request),
      .scalar_rsp_o   (response)
  );

  // Curve ROM, only as a source of n and h for the ROM curves
  curve_id_e rom_curve;
  curve_item_e rom_item;
  word_count_t rom_word_index;
  word_t rom_word;
  curve_mode_t rom_mode;
  word_t rom_header;
  logic rom_valid;

  ipk_curve_rom rom (
      .curve_i (rom_curve),
      .item_i  (rom_item),
      .word_i  (rom_word_index),
      .word_o  (rom_word),
      .mode_o  (rom_mode),
      .header_o(rom_header),
      .valid_o (rom_valid)
  );

  logic unused_rom;
  assign unused_rom = ^{rom_mode, rom_header, rom_valid};

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(negedge clk) begin
    rand_valid <= (random_queue.size() != 0) && (!random_stalls || ($urandom % 3 != 0));
    rand_word.data <= (random_queue.size() != 0) ? random_queue[0] : '0;
  end

  // Cycle counters of the test, updated at the edge the design sees
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rand_valid && rand_ready) void'(random_queue.pop_front());
    if (blind_busy) busy_cycles++;
    if (blind_busy && rand_ready && !rand_valid) stall_cycles++;
  end
  /* verilator lint_on BLKSEQ */

  // Leak watch: while a blinded scalar is prepared, loaded and converted, no word of either
  // bank, of the offset or, when k arrives masked, of its two shares may equal a nonzero word
  // of k, t h n or k + t h n
  localparam int unsigned BankWords = ScalarBits / WordBits;
  localparam int unsigned KeyShareWords = MaxChunks * ChunkWords;

  logic watch;
  logic watch_key;
  word_t watched[3*BankWords];
  int unsigned leaks;

  function automatic logic key_word_leaks(input int w, input word_t value);
    return watch_key && w < KeyShareWords && (dut.key0_q[w*WordBits+:WordBits] == value ||
                                         dut.key1_q[w*WordBits+:WordBits] == value);
  endfunction

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (watch) begin
      for (int w = 0; w < BankWords; w++) begin
        for (int r = 0; r < 3 * BankWords; r++) begin
          if (watched[r] != '0 && (dut.share0_q[w*WordBits+:WordBits] == watched[r] ||
                                   dut.share1_q[w*WordBits+:WordBits] == watched[r] ||
                                   dut.offset_q[w*WordBits+:WordBits] == watched[r] ||
                                   key_word_leaks(
                  w, watched[r]
              ))) begin
            leaks++;
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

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

  function automatic int bit_length(input wide_t value);
    int length = 0;
    for (int i = 0; i < WideBits; i++) begin
      if (value[i]) length = i + 1;
    end
    return length;
  endfunction

  task automatic load(input logic is_public, input logic bank, input logic [ScalarBits-1:0] data,
                      input logic [ScalarBits-1:0] masks, input int chunks = ScalarChunks);
    for (int c = 0; c < chunks; c++) begin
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

  // The public flag and bank are don't-care for a cofactor load, so they are drawn at random
  task automatic load_cofactor_word(input word_t value);
    @(negedge clk);
    load_valid    = 1'b1;
    load_cofactor = 1'b1;
    load_public   = 1'($urandom);
    load_bank     = 1'($urandom);
    load_chunk    = '0;
    load_data     = chunk_t'(value);
    @(negedge clk);
    load_valid    = 1'b0;
    load_cofactor = 1'b0;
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

  task automatic send_mode(input word_count_t words_n);
    curve_mode_t mode;
    mode = '0;
    mode.words_p = words_n;
    mode.words_n = words_n;
    @(negedge clk);
    cfg_valid = 1'b1;
    cfg.sel   = CfgMode;
    cfg.index = '0;
    cfg.data  = word_t'(mode);
    @(negedge clk);
    cfg_valid = 1'b0;
  endtask

  // Domain-oriented AND of two shared bits: each share takes its own domain's product and one
  // cross-domain product, both cross products masked by the same fresh bit
  function automatic logic [1:0] masked_and(input logic [1:0] x, input logic [1:0] y,
                                            input logic fresh);
    logic [1:0] product;
    product[0] = (x[0] & y[0]) ^ (x[0] & y[1]) ^ fresh;
    product[1] = (x[1] & y[1]) ^ (x[1] & y[0]) ^ fresh;
    return product;
  endfunction

  // Scalars of a blinded load: random below n, or one of the edges of the range check
  typedef enum int {
    ScalarRandom,
    ScalarZero,
    ScalarOne,
    ScalarOrderLess,
    ScalarOrder,
    ScalarAbove
  } scalar_case_e;

  // One blinded secret load on a curve with wn words, order n and cofactor h, checked
  // against k + t h n formed here. k arrives in two Boolean shares when use_load_mask is set,
  // and as k and zero otherwise.
  task automatic blinded_load(input int words_n, input logic [ExponentBits-1:0] order,
                              input word_t cofactor, input logic use_load_mask, input string what,
                              output int slot_count,
                              input scalar_case_e scalar_case = ScalarRandom);
    int blind_words;
    int total_words;
    int chunks;
    int expected_cycles;
    wide_t t_value;
    word_t public_word;
    wide_t hn;
    wide_t blinded;
    wide_t k_value;
    wide_t k_limit;
    logic [ScalarBits-1:0] mask_words;
    logic [ScalarBits-1:0] load_masks;
    logic [ScalarBits-1:0] load_values;
    int length;
    int width;
    wide_t offset_words;
    wide_t offset;
    int fresh_count;
    logic [ScalarBits/FreshSteps*WordBits+WordBits-1:0] fresh_words;
    logic [ScalarBits-1:0] converted0;
    logic [ScalarBits-1:0] converted1;
    logic [1:0] sum_carry;
    logic [1:0] carry;
    logic [1:0] borrow;
    logic [1:0] nonzero;
    logic invalid;

    blind_words = (words_n + 1) / 2 + 1;
    total_words = words_n + 1 + blind_words;
    chunks = (words_n + 3) / 4;

    send_mode(word_count_t'(words_n));
    send_modulus(CfgModN, order);
    load_cofactor_word(cofactor);

    // Operands drawn here
    k_limit = wide_t'(1) << (64 * words_n);
    unique case (scalar_case)
      ScalarZero: k_value = '0;
      ScalarOne: k_value = wide_t'(1);
      ScalarOrderLess: k_value = wide_t'(order) - 1'b1;
      ScalarOrder: k_value = wide_t'(order);
      ScalarAbove: k_value = wide_t'(order) + wide_t'(random_bits()) % (k_limit - wide_t'(order));
      default: k_value = wide_t'(random_bits()) % wide_t'(order);
    endcase
    invalid = (k_value == '0) || (k_value >= wide_t'(order));
    t_value = '0;
    mask_words = '0;
    for (int w = 0; w < blind_words; w++) begin
      t_value[w*WordBits+:WordBits] = {$urandom, $urandom};
      random_queue.push_back(t_value[w*WordBits+:WordBits]);
    end
    offset_words = '0;
    for (int w = 0; w < total_words; w++) begin
      offset_words[w*WordBits+:WordBits] = {$urandom, $urandom};
      random_queue.push_back(offset_words[w*WordBits+:WordBits]);
    end
    for (int w = 0; w < total_words; w++) begin
      mask_words[w*WordBits+:WordBits] = {$urandom, $urandom};
      random_queue.push_back(mask_words[w*WordBits+:WordBits]);
    end
    hn = wide_t'(order) * wide_t'(cofactor);
    blinded = k_value + t_value * hn;
    length = bit_length(hn) + 64 * blind_words;
    width = 64 * total_words;

    for (int w = 0; w < BankWords; w++) begin
      watched[w] = k_value[w*WordBits+:WordBits];
      watched[BankWords+w] = word_t'((t_value * hn) >> (w * WordBits));
      watched[2*BankWords+w] = blinded[w*WordBits+:WordBits];
    end

    // A secret word that equals a word of h n shifted by up to 64 rw bits is not watched. The
    // bank holds those public multiples of h n while t h n is formed, and the top words of both
    // are small numbers (often 1) that coincide by chance.
    for (int shift = 0; shift <= 64 * blind_words; shift++) begin
      for (int w = 0; w < BankWords; w++) begin
        public_word = word_t'((hn << shift) >> (w * WordBits));
        for (int r = 0; r < 3 * BankWords; r++) begin
          if (watched[r] == public_word) watched[r] = '0;
        end
      end
    end
    watch = 1'b1;
    watch_key = use_load_mask;

    // Preparation
    busy_cycles = 0;
    stall_cycles = 0;
    @(negedge clk);
    blind_start = 1'b1;
    @(negedge clk);
    blind_start = 1'b0;
    while (blind_busy) @(negedge clk);
    expected_cycles = blind_words + total_words + 64 * (words_n + 1) +
        64 * blind_words * total_words + total_words;
    expect_that(busy_cycles - stall_cycles == expected_cycles, $sformatf(
                "%s: preparation takes %0d cycles besides waits, not %0d",
                what,
                expected_cycles,
                busy_cycles - stall_cycles
                ));
    expect_that(32'(slots) == length, $sformatf(
                "%s: slot count %0d, expected bitlen(h n) + 64 rw = %0d", what, slots, length));
    if (!invalid) begin
      expect_that(blinded < (wide_t'(1) << length), $sformatf(
                  "%s: k + t h n fits the slot count", what));
    end
    slot_count = int'(slots);

    // The sum left by the preparation is t h n + X, X being the offset rotated left by 64 rw
    // bits within the width
    offset = ((offset_words << (64 * blind_words)) | (offset_words >> (width - 64 * blind_words)))
        & ((wide_t'(1) << width) - 1'b1);
    expect_that(
        dut.offset_q == offset[ScalarBits-1:0] && (dut.share0_q ^ dut.share1_q) ==
                    ScalarBits'((t_value * hn + offset) & ((wide_t'(1) << width) - 1'b1)),
        $sformatf("%s: preparation leaves t h n + X in shares and X rotated", what));

    // Secret load, chunks in ascending order, then the pass over the width, which takes one
    // random word at every 12th bit and uses its low 60 bits, five a bit. The mask share carries stale words above wn in its last
    // chunk, as a register-file entry can, and the load must drop them.
    load_masks = '0;
    if (use_load_mask) begin
      load_masks = random_bits();
      for (int c = chunks; c < ScalarChunks; c++) load_masks[c*ChunkBits+:ChunkBits] = '0;
    end
    load_values = k_value[ScalarBits-1:0] ^ load_masks;
    if (use_load_mask) begin
      for (int w = words_n; w < 4 * chunks; w++) load_values[w*WordBits+:WordBits] = '0;
    end
    fresh_words = '0;
    fresh_count = (width + FreshSteps - 1) / FreshSteps;
    for (int w = 0; w < fresh_count; w++) begin
      fresh_words[w*WordBits+:WordBits] = {$urandom, $urandom};
      random_queue.push_back(fresh_words[w*WordBits+:WordBits]);
    end
    busy_cycles  = 0;
    stall_cycles = 0;
    load(1'b0, 1'b0, load_values, load_masks, chunks);
    while (blind_busy) @(negedge clk);
    watch = 1'b0;
    expect_that(busy_cycles - stall_cycles == 2 * width, $sformatf(
                "%s: the pass takes %0d cycles besides waits, not %0d",
                what,
                busy_cycles - stall_cycles,
                2 * width
                ));
    expect_that(random_queue.size() == 0, $sformatf(
                "%s: the pass takes %0d random words", what, fresh_count));
    expect_that(leaks == 0, $sformatf(
                "%s: %0d words equal a word of k, t h n or k + t h n", what, leaks));
    leaks = 0;

    // Shares of the pass, bit by bit: u0 in bank 1 and u1 in bank 0, a0 and a1 from the load,
    // five fresh bits a step for the two ANDs of the carry of k + B, (a AND u) XOR (c AND
    // (a XOR u)), the AND of its sum and ~X, of k and ~n, and of the OR of k
    converted0 = mask_words[ScalarBits-1:0];
    converted1 = converted0 ^ ScalarBits'((t_value * hn + offset) & ((wide_t'(1) << width) - 1'b1));
    sum_carry = 2'b00;
    carry = 2'b01;
    borrow = 2'b01;
    nonzero = 2'b00;
    for (int j = 0; j < width; j++) begin
      logic [1:0] u;
      logic [1:0] a;
      logic [1:0] sum_share;
      logic q;
      logic order_bit;
      logic [FreshBits-1:0] r;
      u = {converted0[j], converted1[j]};
      a = (j < 64 * words_n) ? {load_masks[j], load_values[j]} : 2'b00;
      q = !offset[j];
      order_bit = (j < ExponentBits) ? order[j] : 1'b0;
      r = fresh_words[(j/FreshSteps)*WordBits+(j%FreshSteps)*FreshBits+:FreshBits];
      sum_share = a ^ u ^ sum_carry;
      sum_carry = masked_and(a, u, r[0]) ^ masked_and(sum_carry, a ^ u, r[4]);
      converted1[j] = sum_share[0] ^ q ^ carry[0];
      converted0[j] = sum_share[1] ^ carry[1];
      carry = masked_and(sum_share, carry, r[1]) ^ ({2{q}} & (sum_share ^ carry));
      borrow = masked_and(a, borrow, r[2]) ^ ({2{!order_bit}} & (a ^ borrow));
      nonzero = a ^ nonzero ^ masked_and(a, nonzero, r[3]);
    end
    expect_that(
        (borrow[0] ^ borrow[1]) == (k_value >= wide_t'(order)) &&
                    (nonzero[0] ^ nonzero[1]) == (k_value != '0),
        $sformatf("%s: model of the range chains", what));
    expect_that(range_invalid == invalid, $sformatf(
                "%s: range verdict %0d, expected %0d", what, range_invalid, invalid));

    errors = 0;
    for (int i = 0; i < ScalarBits; i++) begin
      read(ScalarBit, loop_count_t'(i));
      if ((response.share0 ^ response.share1) != blinded[i]) errors++;
      if (response.share0 != converted0[i] || response.share1 != converted1[i]) errors++;
    end
    expect_that(errors == 0, $sformatf("%s: shares of k + t h n as the masked pass gives", what));

    errors = 0;
    for (int i = 0; i < length; i++) begin
      read(ScalarLadder, loop_count_t'(i));
      if ((response.share0 ^ response.share1) != (blinded[i] ^ blinded[i+1])) errors++;
    end
    expect_that(errors == 0, $sformatf("%s: ladder bits over %0d slots", what, length));
    expect_that(
        dut.share1_q != blinded[ScalarBits-1:0] && dut.share0_q != '0 &&
                    dut.offset_q != blinded[ScalarBits-1:0],
        $sformatf("%s: no bank holds k + t h n in the clear", what));

    // A later cofactor load leaves the shares alone
    converted0 = dut.share0_q;
    load_cofactor_word(cofactor);
    expect_that(
        dut.share0_q == converted0 && (dut.share0_q ^ dut.share1_q) == blinded[ScalarBits-1:0],
        $sformatf("%s: cofactor load keeps the shares", what));
  endtask

  initial begin
    int slot_count;
    int first_slots;
    int rom_slots[4];
    curve_id_e rom_curves[4];
    word_t cofactors[5];
    logic saved_parity;

    passed = 0;
    failed = 0;
    watch = 1'b0;
    watch_key = 1'b0;
    leaks = 0;
    clear = 1'b0;
    cfg_valid = 1'b0;
    cfg = '0;
    load_valid = 1'b0;
    load_public = 1'b0;
    load_bank = 1'b0;
    load_cofactor = 1'b0;
    load_chunk = '0;
    load_data = '0;
    load_mask = '0;
    blind_start = 1'b0;
    random_stalls = 1'b0;
    request = '0;
    rom_curve = CurveP256;
    rom_item = CurveItemN;
    rom_word_index = '0;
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
      send_mode(0);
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

    // Secret scalar in two shares, without blinding
    for (int round = 0; round < 3; round++) begin
      secret = random_bits();
      mask   = random_bits();
      load(1'b0, 1'b0, secret ^ mask, mask);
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

    // Blinding on random orders of 2 to 9 words, cofactors 1 to 2^64 - 1, with and without
    // stalls of the random words and with and without a load mask
    cofactors = '{64'd1, 64'd2, 64'd4, 64'hfe48, 64'hffff_ffff_ffff_ffff};
    for (int round = 0; round < 16; round++) begin
      int words_n;
      logic [ExponentBits-1:0] order;
      word_t cofactor;
      words_n = 2 + round % 8;
      order   = ExponentBits'(random_bits());
      for (int w = words_n; w < Words; w++) order[w*WordBits+:WordBits] = '0;
      order[0] = 1'b1;
      order[words_n*WordBits-1-($urandom%8)] = 1'b1;
      cofactor = (round % 6 == 5) ? {$urandom, $urandom} : cofactors[round%5];
      random_stalls = round[0];
      blinded_load(words_n, order, cofactor, round[1], $sformatf(
                   "wn %0d, h %0h, round %0d", words_n, cofactor, round), slot_count);
    end
    random_stalls = 1'b0;

    // Range verdicts at the edges of [1, n - 1], with k in shares and in the clear
    for (int round = 0; round < 10; round++) begin
      int words_n;
      logic [ExponentBits-1:0] order;
      scalar_case_e scalar_case;
      words_n = 2 + (round * 3) % 8;
      order   = ExponentBits'(random_bits());
      for (int w = words_n; w < Words; w++) order[w*WordBits+:WordBits] = '0;
      order[0] = 1'b1;
      order[words_n*WordBits-1] = 1'b1;
      scalar_case = scalar_case_e'(1 + round % 5);
      blinded_load(words_n, order, 64'd2, !round[2], $sformatf(
                   "wn %0d, %s, round %0d", words_n, scalar_case.name(), round), slot_count,
                   scalar_case);
    end

    // The slot count is public: a second scalar and t on the same curve give the same count
    modulus_n = ExponentBits'(random_bits());
    modulus_n[ExponentBits-1:4*WordBits] = '0;
    modulus_n[4*WordBits-1] = 1'b1;
    modulus_n[0] = 1'b1;
    blinded_load(4, modulus_n, 64'd4, 1'b1, "same curve, first scalar", first_slots);
    blinded_load(4, modulus_n, 64'd4, 1'b0, "same curve, second scalar", slot_count);
    expect_that(first_slots == slot_count, "slot count does not depend on k or t");

    // Slot counts of the ROM curves against the specification's table, with n and h taken
    // from the curve ROM
    rom_curves = '{CurveP256, CurveP224, CurveB233, CurveB283};
    rom_slots  = '{448, 416, 426, 539};
    for (int c = 0; c < 4; c++) begin
      word_t cofactor;
      rom_curve = rom_curves[c];
      rom_item  = CurveItemN;
      modulus_n = '0;
      for (int w = 0; w < Words; w++) begin
        rom_word_index = word_count_t'(w);
        #1;
        if (w < int'(rom_mode.words_n)) modulus_n[w*WordBits+:WordBits] = rom_word;
      end
      rom_item = CurveItemCofactor;
      rom_word_index = '0;
      #1;
      cofactor = rom_word;
      blinded_load(int'(rom_mode.words_n), modulus_n, cofactor, 1'b1, rom_curve.name(), slot_count);
      expect_that(slot_count == rom_slots[c], $sformatf(
                  "%s runs %0d slots, the specification gives %0d",
                  rom_curve.name(),
                  slot_count,
                  rom_slots[c]
                  ));
    end

    // Public pair of the joint multiplication
    send_mode(0);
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

    // Clear in the middle of a preparation, then a full preparation
    modulus_n = ExponentBits'(random_bits());
    modulus_n[ExponentBits-1:4*WordBits] = '0;
    modulus_n[4*WordBits-1] = 1'b1;
    modulus_n[0] = 1'b1;
    send_mode(4);
    send_modulus(CfgModN, modulus_n);
    load_cofactor_word(64'd1);
    for (int w = 0; w < 16; w++) random_queue.push_back({$urandom, $urandom});
    @(negedge clk);
    blind_start = 1'b1;
    @(negedge clk);
    blind_start = 1'b0;
    repeat (200) @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    random_queue.delete();
    expect_that(
        !blind_busy && slots == '0 && !parity_error && dut.share0_q == '0 && dut.share1_q == '0,
        "clear stops the preparation and empties the banks");
    blinded_load(4, modulus_n, 64'd2, 1'b0, "after a clear", slot_count);

    // Reset in the middle of a preparation, and a cofactor load in the first cycle after it
    send_mode(3);
    for (int w = 0; w < 16; w++) random_queue.push_back({$urandom, $urandom});
    @(negedge clk);
    blind_start = 1'b1;
    @(negedge clk);
    blind_start = 1'b0;
    repeat (100) @(negedge clk);
    rst_n = 1'b0;
    @(negedge clk);
    random_queue.delete();
    expect_that(!blind_busy && slots == '0 && dut.share1_q == '0, "reset empties the banks");
    rst_n = 1'b1;
    modulus_n[ExponentBits-1:3*WordBits] = '0;
    modulus_n[3*WordBits-1] = 1'b1;
    blinded_load(3, modulus_n, 64'd2, 1'b1, "after a reset", slot_count);

    // A flipped parity bit is reported in the cycle it is seen
    @(negedge clk);
    expect_that(!parity_error, "no parity error before the flip");
    saved_parity = dut.parity_q;
    force dut.parity_q = ~saved_parity;
    #1;
    expect_that(parity_error, "flipped parity bit reported");
    @(negedge clk);
    release dut.parity_q;
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
    expect_that(!parity_error, "no parity error after the clear");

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

    $finish;
  end

  // The verdict comes after Verilator's $finish message, as the log's last line
  final $display("%0d passed, %0d failed", passed, failed);

endmodule
