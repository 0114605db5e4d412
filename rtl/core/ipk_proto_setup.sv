// Curve set-up of one core.
// We send the curve mode, p, n, the dummy-row seed and the start command over the set-up bus,
// then fill the curve constants of the register file and wait until the multiplier and the ALU
// have finished their own set-up. A ROM curve's constants are copied from the curve ROM one word
// a cycle. A loaded curve's constants are derived from the staged table by a word-serial engine
// that only adds and doubles, so its length depends on the word counts alone, and the table's
// acceptance rules are checked on the way. A binary table has no p, so 2^m goes out in its place,
// which gives the scalar register 2^m - 2 for the field inversion.
module ipk_proto_setup
  import ipk_pkg::*;
#(
    parameter type cfg_t = ipk_pkg::cfg_wr_t,
    parameter type rf_wr_t = ipk_pkg::rf_wr_t,
    // Dummy-row seed of a public job. The multiplier never runs in secret mode during a
    // verification, so this seed only leaves its generator in a defined state.
    parameter word_t PublicSeed = 64'h9e37_79b9_7f4a_7c15
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         start_i,
    input  logic                         abort_i,
    input  word_count_t                  words_p_i,
    input  word_count_t                  words_n_i,
    input  curve_mode_t                  mode_i,
    input  logic                         loaded_i = 1'b0,
    input  word_t                        header_i = '0,
    input  word_t                        seed_i = PublicSeed,
    output logic                         done_o,
    output logic                         mismatch_o,
    output logic                         invalid_o,
    output field_mode_e                  field_mode_o,
    output logic                         a_minus_3_o,
    output logic        [DegreeBits-1:0] bits_p_o,
    output logic        [DegreeBits-1:0] bits_n_o,
    output logic                         parity_error_o,

    // Staged table reads, data one cycle after the request
    output logic        ram_valid_o,
    output stage_addr_t ram_addr_o,
    input  word_t       ram_rdata_i,

    // Curve ROM and register file
    output curve_item_e rom_item_o,
    output word_count_t rom_word_o,
    input  word_t       rom_word_i,
    output logic        rf_wr_valid_o,
    output rf_wr_t      rf_wr_o,

    // Set-up bus
    output logic cfg_valid_o,
    output cfg_t cfg_o,
    input  logic mul_cfg_busy_i,
    input  logic alu_cfg_busy_i
);

  localparam int unsigned CountBits = 8;
  localparam int unsigned ConstItems = 8;
  localparam int unsigned ProgramBits = 5;
  localparam int unsigned RepeatBits = 11;
  localparam int unsigned MinFieldBits = 128;

  // Curve constants in the register file, as the microcode expects them. G is parked in z2
  // and s3 because the inversion inside RtVerifyScalars uses gx and gy for its window table.
  localparam rf_addr_t RegOneP = 5'd0;
  localparam rf_addr_t RegA = 5'd1;
  localparam rf_addr_t RegB = 5'd2;
  localparam rf_addr_t RegB3 = 5'd3;
  localparam rf_addr_t RegR2P = 5'd4;
  localparam rf_addr_t RegR2N = 5'd5;
  localparam rf_addr_t RegZ2 = 5'd11;
  localparam rf_addr_t RegS3 = 5'd31;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [DegreeBits-1:0] bit_length_t;
  typedef logic [ProgramBits-1:0] program_t;
  typedef logic [RepeatBits-1:0] repeat_t;

  typedef enum logic [2:0] {
    SetupIdle,
    SetupConfig,
    SetupConst,
    SetupDerive,
    SetupWait
  } setup_state_e;

  typedef enum logic [2:0] {
    ConfigMode,
    ConfigP,
    ConfigN,
    ConfigSeed,
    ConfigStart
  } config_phase_e;

  // Derivation steps. Every value is kept in [-M, M) as a word-serial two's complement number
  // with a separate sign, so a doubling subtracts M when the value is not negative and adds it
  // otherwise (non-restoring), and only the final emit makes it canonical. On a binary field a
  // doubling is a shift by x, folded by the polynomial when bit m - 1 was set.
  typedef enum logic [2:0] {
    DeriveModulus,
    DeriveLoad,
    DeriveAdd,
    DeriveDouble,
    DeriveEmit,
    DeriveEnd
  } derive_op_e;

  typedef enum logic [2:0] {
    ItemP,
    ItemA,
    ItemB,
    ItemGx,
    ItemGy,
    ItemN,
    ItemOne
  } table_item_e;

  typedef struct packed {
    derive_op_e  op;
    table_item_e item;
    rf_addr_t    target;
    logic        order;
    logic        prime_only;
  } derive_step_t;

  // Set-up state, covered by one parity bit
  typedef struct packed {
    setup_state_e state;
    count_t       count;
    logic         done;
    logic         mismatch;
    logic         invalid;
    logic         a_minus_3;
    bit_length_t  bits_p;
    bit_length_t  bits_n;
    program_t     pc;
    repeat_t      repeats;
    word_count_t  cycle;
    logic         sign;
    logic [1:0]   carry;
    logic         shift;
    logic         nonzero;
    logic         all_ones;
  } setup_t;

  setup_t setup_q, setup_d;
  logic setup_parity_q;

  // Mode of a loaded curve from its header
  logic [3:0] header_field;
  logic header_penta;
  logic [2:0] header_reserved;
  word_count_t header_wp;
  word_count_t header_wn;
  logic [11:0] header_m;
  logic [11:0] header_k1;
  logic [11:0] header_k2;
  logic [11:0] header_k3;
  logic [11:0] header_span;
  logic header_fast;
  logic header_ok;
  curve_mode_t header_mode;

  assign header_field = header_i[3:0];
  assign header_penta = header_i[4];
  assign header_reserved = header_i[7:5];
  assign header_wp = header_i[11:8];
  assign header_wn = header_i[15:12];
  assign header_m = header_i[27:16];
  assign header_k1 = header_i[39:28];
  assign header_k2 = header_i[51:40];
  assign header_k3 = header_i[63:52];
  assign header_span = header_m - header_k3;
  assign header_fast = (header_span >= 12'd64) && (14'(header_span) * 14'd3 >= 14'(header_m) - 14'd1);

  always_comb begin
    header_ok = (header_reserved == '0) && (header_wp >= 4'd2) && (32'(header_wp) <= MaxWords) &&
        (header_wn >= 4'd2) && (32'(header_wn) <= MaxWords) && (header_wp == words_p_i) &&
        (header_wn == words_n_i);
    if (header_field == 4'd0) begin
      header_ok = header_ok && !header_penta && (header_i[63:16] == '0);
    end else if (header_field == 4'd1) begin
      header_ok = header_ok && (header_m >= 12'(MinFieldBits)) &&
          (32'(header_m) <= MaxWords * WordBits) &&
          (4'((header_m + 12'd63) >> 6) == header_wp) && (header_k3 < header_m) &&
          (header_k3 != '0);
      if (header_penta) begin
        header_ok = header_ok && (header_k2 < header_k3) && (header_k1 < header_k2) &&
            (header_k1 != '0);
      end else begin
        header_ok = header_ok && (header_k1 == '0) && (header_k2 == '0);
      end
      // Carry-less Montgomery needs x^m inside the field words
      if (!header_fast) begin
        header_ok = header_ok && (32'(header_m) < 32'(header_wp) * WordBits);
      end
    end else begin
      header_ok = 1'b0;
    end
  end

  always_comb begin
    header_mode = '0;
    header_mode.words_p = header_wp;
    header_mode.words_n = header_wn;
    if (header_field == 4'd1) begin
      header_mode.field_mode = header_fast ? FieldBinaryFast : FieldBinaryMont;
      header_mode.m = degree_t'(header_m);
      header_mode.k1 = degree_t'(header_k1);
      header_mode.k2 = degree_t'(header_k2);
      header_mode.k3 = degree_t'(header_k3);
      header_mode.pentanomial = header_penta;
    end
  end

  curve_mode_t mode;
  logic binary;
  logic montgomery;

  assign mode = loaded_i ? header_mode : mode_i;
  assign binary = (mode.field_mode != FieldPrime);
  assign montgomery = (mode.field_mode != FieldBinaryFast);

  // Table geometry
  stage_addr_t address_p;
  stage_addr_t address_n;

  assign address_p = StageCurveAddr + stage_addr_t'(1);
  assign address_n = address_p +
      stage_addr_t'(words_p_i) * (binary ? stage_addr_t'(4) : stage_addr_t'(5));

  // Bit length of an element from its word count and top word
  function automatic bit_length_t element_bits(word_count_t words, word_t top);
    bit_length_t length;
    length = bit_length_t'({words - 1'b1, 6'd0});
    for (int unsigned i = 0; i < WordBits; i++) begin
      if (top[i]) begin
        length = bit_length_t'({words - 1'b1, 6'd0}) + bit_length_t'(i + 1);
      end
    end
    return length;
  endfunction

  // Bus sequence. Words of p and n are read one cycle before they go out, and count holds
  // {phase, word, read slot}.
  config_phase_e config_phase;
  word_count_t config_word;
  logic config_read;

  assign config_phase = config_phase_e'(setup_q.count[7:5]);
  assign config_word  = setup_q.count[4:1];
  assign config_read  = !setup_q.count[0];

  // Word of 2^m, sent in place of p on a binary curve
  word_t field_power;

  assign field_power = (config_word == word_count_t'(mode.m >> 6)) ?
      (word_t'(1) << mode.m[5:0]) : '0;

  // Derivation program
  derive_step_t step;
  logic derive_ram;
  logic derive_words_extra;
  word_count_t derive_words;
  word_count_t derive_cycles;
  repeat_t derive_repeats;
  stage_addr_t derive_base;
  logic derive_skip;

  function automatic derive_step_t program_step(program_t pc);
    derive_step_t s;
    s = '{op: DeriveEnd, item: ItemOne, target: '0, order: 1'b0, prime_only: 1'b0};
    unique case (pc)
      5'd0: s = '{DeriveModulus, ItemP, '0, 1'b0, 1'b0};
      5'd1: s = '{DeriveLoad, ItemOne, '0, 1'b0, 1'b0};
      5'd2: s = '{DeriveDouble, ItemOne, '0, 1'b0, 1'b0};
      5'd3: s = '{DeriveEmit, ItemOne, RegOneP, 1'b0, 1'b0};
      5'd4: s = '{DeriveDouble, ItemOne, '0, 1'b0, 1'b0};
      5'd5: s = '{DeriveEmit, ItemOne, RegR2P, 1'b0, 1'b0};
      5'd6: s = '{DeriveLoad, ItemA, '0, 1'b0, 1'b0};
      5'd7: s = '{DeriveDouble, ItemA, '0, 1'b0, 1'b0};
      5'd8: s = '{DeriveEmit, ItemA, RegA, 1'b0, 1'b0};
      5'd9: s = '{DeriveLoad, ItemB, '0, 1'b0, 1'b0};
      5'd10: s = '{DeriveDouble, ItemB, '0, 1'b0, 1'b0};
      5'd11: s = '{DeriveEmit, ItemB, RegB, 1'b0, 1'b0};
      5'd12: s = '{DeriveLoad, ItemB, '0, 1'b0, 1'b1};
      5'd13: s = '{DeriveAdd, ItemB, '0, 1'b0, 1'b1};
      5'd14: s = '{DeriveAdd, ItemB, '0, 1'b0, 1'b1};
      5'd15: s = '{DeriveDouble, ItemB, '0, 1'b0, 1'b1};
      5'd16: s = '{DeriveEmit, ItemB, RegB3, 1'b0, 1'b1};
      5'd17: s = '{DeriveLoad, ItemGx, '0, 1'b0, 1'b0};
      5'd18: s = '{DeriveDouble, ItemGx, '0, 1'b0, 1'b0};
      5'd19: s = '{DeriveEmit, ItemGx, RegZ2, 1'b0, 1'b0};
      5'd20: s = '{DeriveLoad, ItemGy, '0, 1'b0, 1'b0};
      5'd21: s = '{DeriveDouble, ItemGy, '0, 1'b0, 1'b0};
      5'd22: s = '{DeriveEmit, ItemGy, RegS3, 1'b0, 1'b0};
      5'd23: s = '{DeriveModulus, ItemN, '0, 1'b1, 1'b0};
      5'd24: s = '{DeriveLoad, ItemOne, '0, 1'b1, 1'b0};
      5'd25: s = '{DeriveDouble, ItemOne, '0, 1'b1, 1'b0};
      5'd26: s = '{DeriveEmit, ItemOne, RegR2N, 1'b1, 1'b0};
      default: ;
    endcase
    return s;
  endfunction

  assign step = program_step(setup_q.pc);

  // A fast binary field has no Montgomery factor, so its doublings and 3 b are skipped. The
  // order's load reads one word more, the cofactor.
  assign derive_skip = !step.order && ((step.prime_only && binary) ||
      (step.op == DeriveDouble && !montgomery));
  assign derive_ram = (step.op inside {DeriveLoad, DeriveAdd} && step.item != ItemOne) ||
      (step.op == DeriveModulus && !(binary && !step.order));
  assign derive_words_extra = (step.op == DeriveModulus) && step.order;
  assign derive_words = step.order ? words_n_i : words_p_i;
  assign derive_cycles = derive_words + word_count_t'(derive_ram) +
      word_count_t'(derive_words_extra);
  assign derive_repeats = step.order ? repeat_t'({words_n_i, 7'd0}) : repeat_t'({words_p_i, 6'd0});

  always_comb begin
    unique case (step.item)
      ItemP:   derive_base = address_p;
      ItemA:   derive_base = address_p + stage_addr_t'(binary ? 0 : 1) * stage_addr_t'(words_p_i);
      ItemB:   derive_base = address_p + stage_addr_t'(binary ? 1 : 2) * stage_addr_t'(words_p_i);
      ItemGx:  derive_base = address_p + stage_addr_t'(binary ? 2 : 3) * stage_addr_t'(words_p_i);
      ItemGy:  derive_base = address_p + stage_addr_t'(binary ? 3 : 4) * stage_addr_t'(words_p_i);
      default: derive_base = address_n;
    endcase
  end

  // Engine registers, value Y with its sign in setup_q and modulus M
  elem_t value_q;
  elem_t modulus_q;
  word_count_t word;
  logic word_valid;
  logic last_word;
  logic cofactor_word;
  word_t value_word;
  word_t modulus_word;
  word_t input_word;

  assign word = setup_q.cycle - word_count_t'(derive_ram);
  assign word_valid = (setup_q.state == SetupDerive) && !derive_skip &&
      (setup_q.cycle >= word_count_t'(derive_ram)) && (step.op != DeriveEnd) &&
      !(step.op == DeriveModulus && !derive_ram);
  assign last_word = word_valid && (word == derive_words - 1'b1);
  assign cofactor_word = word_valid && derive_words_extra && (word == derive_words);
  assign value_word = value_q[word*WordBits+:WordBits];
  assign modulus_word = modulus_q[word*WordBits+:WordBits];
  assign input_word = (step.item == ItemOne) ? word_t'(word == '0) : ram_rdata_i;

  // Polynomial and the bits at and above m of a word
  elem_t polynomial;
  word_t high_mask;
  word_count_t top_word;
  logic [5:0] top_bit;

  always_comb begin
    polynomial = '0;
    polynomial[0] = 1'b1;
    polynomial[mode.k3] = 1'b1;
    if (mode.pentanomial) begin
      polynomial[mode.k2] = 1'b1;
      polynomial[mode.k1] = 1'b1;
    end
    if (32'(mode.m) < ElemBits) begin
      polynomial[mode.m] = 1'b1;
    end
  end

  assign top_word = word_count_t'((mode.m - 1'b1) >> 6);
  assign top_bit  = 6'(mode.m - 1'b1);

  always_comb begin
    if (word > top_word) begin
      high_mask = '1;
    end else if (word < top_word) begin
      high_mask = '0;
    end else begin
      high_mask = ~((word_t'(2) << top_bit) - 1'b1);
    end
  end

  // One word of A + B + C. A is Y, 2 Y or nothing, B the table word, C is -M, M or nothing.
  // The group order is an integer modulus on either field.
  logic carryless;
  logic subtract;
  logic add_modulus;
  word_t operand_a;
  word_t operand_b;
  word_t operand_c;
  logic [WordBits+1:0] word_sum;
  word_t result_word;
  logic high_a;
  logic sign_next;

  assign carryless = binary && !step.order;

  always_comb begin
    subtract = 1'b0;
    add_modulus = 1'b0;
    operand_a = '0;
    operand_b = '0;
    high_a = 1'b0;
    unique case (step.op)
      DeriveLoad: begin
        operand_b = input_word;
        subtract  = 1'b1;
      end
      DeriveAdd: begin
        operand_a = value_word;
        operand_b = input_word;
        high_a = setup_q.sign;
        subtract = !setup_q.sign;
      end
      DeriveDouble: begin
        operand_a = {value_word[WordBits-2:0], (word != '0) && setup_q.shift};
        high_a = value_word[WordBits-1];
        subtract = !setup_q.sign;
        add_modulus = setup_q.sign;
      end
      DeriveEmit: begin
        operand_a = value_word;
        high_a = setup_q.sign;
        add_modulus = setup_q.sign;
      end
      default: ;
    endcase
    operand_c = subtract ? ~modulus_word : (add_modulus ? modulus_word : '0);
    word_sum = (WordBits + 2)'(operand_a) + (WordBits + 2)'(operand_b) +
        (WordBits + 2)'(operand_c) + (WordBits + 2)'(word == '0 ? 2'(subtract) : setup_q.carry);
    if (carryless) begin
      operand_c   = (step.op == DeriveDouble && setup_q.sign) ? modulus_word : '0;
      result_word = operand_a ^ operand_b ^ operand_c;
    end else begin
      result_word = word_sum[WordBits-1:0];
    end
    sign_next = high_a ^ subtract ^ word_sum[WordBits];
  end

  // Acceptance rules of the body. A prime p is odd, has its top word nonzero and at least
  // 128 bits. a, b, Gx and Gy are below p or of degree below m, b is nonzero. n is odd with its
  // top word nonzero, and h is nonzero.
  logic load_fail;
  logic modulus_fail;

  always_comb begin
    load_fail = 1'b0;
    modulus_fail = 1'b0;
    if (step.op == DeriveLoad && step.item != ItemOne && !step.prime_only) begin
      if (carryless) begin
        load_fail = word_valid && ((input_word & high_mask) != '0);
      end else begin
        load_fail = last_word && !sign_next;
      end
      if (step.item == ItemB) begin
        load_fail = load_fail || (last_word && !setup_q.nonzero && input_word == '0);
      end
    end
    if (step.op == DeriveModulus && derive_ram) begin
      modulus_fail = (word_valid && word == '0 && !input_word[0]) ||
          (last_word && input_word == '0) || (cofactor_word && input_word == '0);
      if (!step.order) begin
        modulus_fail = modulus_fail || (last_word && words_p_i == 4'd2 && !input_word[WordBits-1]);
      end
    end
  end

  // Register file writes, from the ROM or from the engine
  curve_item_e const_item;
  rf_addr_t const_register;
  logic const_order;
  logic [2:0] const_index;
  word_count_t const_word;
  logic const_last;

  assign const_index = setup_q.count[6:4];
  assign const_word  = setup_q.count[3:0];

  always_comb begin
    const_order = 1'b0;
    unique case (const_index)
      3'd0: begin
        const_item = CurveItemOneP;
        const_register = RegOneP;
      end
      3'd1: begin
        const_item = CurveItemAMont;
        const_register = RegA;
      end
      3'd2: begin
        const_item = CurveItemBMont;
        const_register = RegB;
      end
      3'd3: begin
        const_item = CurveItemB3Mont;
        const_register = RegB3;
      end
      3'd4: begin
        const_item = CurveItemR2P;
        const_register = RegR2P;
      end
      3'd5: begin
        const_item = CurveItemR2N;
        const_register = RegR2N;
        const_order = 1'b1;
      end
      3'd6: begin
        const_item = CurveItemGxMont;
        const_register = RegZ2;
      end
      default: begin
        const_item = CurveItemGyMont;
        const_register = RegS3;
      end
    endcase
  end

  assign const_last = const_word == (const_order ? words_n_i : words_p_i) - 1'b1;

  logic emit;
  rf_addr_t write_register;
  word_count_t write_word;
  word_t write_data;

  assign emit = word_valid && (step.op == DeriveEmit);
  assign write_register = emit ? step.target : const_register;
  assign write_word = emit ? word : const_word;
  assign write_data = emit ? result_word : rom_word_i;

  assign rf_wr_valid_o = (setup_q.state == SetupConst) || emit;
  assign rf_wr_o.addr = write_register;
  assign rf_wr_o.chunk = chunk_index_t'(write_word >> 2);
  assign rf_wr_o.word_enable = ChunkWords'(1) << write_word[1:0];
  assign rf_wr_o.data = {ChunkWords{write_data}};

  // While p and n of a ROM curve go out on the bus, the ROM answers with its own words of p
  // and n, and a staged table that differs from the ROM is reported, because the two must be
  // equal
  logic config_compare;

  assign config_compare = (setup_q.state == SetupConfig) && !config_read && !loaded_i &&
      ((config_phase == ConfigN) || (config_phase == ConfigP && !binary));
  assign rom_item_o = (setup_q.state == SetupConfig) ?
      ((config_phase == ConfigN) ? CurveItemN : CurveItemP) : const_item;
  assign rom_word_o = (setup_q.state == SetupConfig) ? config_word : const_word;

  // Bus and table reads
  always_comb begin
    cfg_valid_o = 1'b0;
    cfg_o = '0;
    ram_valid_o = 1'b0;
    ram_addr_o = '0;
    if (setup_q.state == SetupConfig) begin
      unique case (config_phase)
        ConfigMode: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgMode;
          cfg_o.data  = word_t'(mode);
        end
        ConfigP: begin
          cfg_valid_o = !config_read;
          cfg_o.sel   = CfgModP;
          cfg_o.index = config_word;
          cfg_o.data  = binary ? field_power : ram_rdata_i;
          ram_valid_o = config_read && !binary;
          ram_addr_o  = address_p + stage_addr_t'(config_word);
        end
        ConfigN: begin
          cfg_valid_o = !config_read;
          cfg_o.sel   = CfgModN;
          cfg_o.index = config_word;
          cfg_o.data  = ram_rdata_i;
          ram_valid_o = config_read;
          ram_addr_o  = address_n + stage_addr_t'(config_word);
        end
        ConfigSeed: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgSeed;
          cfg_o.data  = seed_i;
        end
        default: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgStart;
        end
      endcase
    end else if (setup_q.state == SetupDerive) begin
      ram_valid_o = derive_ram && !derive_skip && (setup_q.cycle < derive_cycles - 1'b1);
      ram_addr_o  = derive_base + stage_addr_t'(setup_q.cycle);
    end
  end

  // Engine datapath
  always_ff @(posedge clk_i) begin
    if (word_valid && !cofactor_word) begin
      unique case (step.op)
        DeriveModulus: modulus_q[word*WordBits+:WordBits] <= input_word;
        DeriveLoad: value_q[word*WordBits+:WordBits] <= input_word;
        DeriveAdd, DeriveDouble: value_q[word*WordBits+:WordBits] <= result_word;
        default: ;
      endcase
    end
    if (setup_q.state == SetupDerive && step.op == DeriveModulus && binary && !step.order) begin
      modulus_q <= polynomial;
    end
  end

  // Sequence
  always_comb begin
    setup_d = setup_q;
    setup_d.done = 1'b0;

    if (abort_i) begin
      setup_d.state = SetupIdle;
    end else begin
      unique case (setup_q.state)
        SetupIdle: begin
          if (start_i) begin
            setup_d.count = '0;
            setup_d.mismatch = 1'b0;
            setup_d.invalid = 1'b0;
            setup_d.a_minus_3 = 1'b0;
            setup_d.state = SetupConfig;
            if (loaded_i && !header_ok) begin
              setup_d.invalid = 1'b1;
              setup_d.state   = SetupWait;
            end
          end
        end

        SetupConfig: begin
          setup_d.count = setup_q.count + 1'b1;
          if (config_compare && ram_rdata_i != rom_word_i) begin
            setup_d.mismatch = 1'b1;
          end
          unique case (config_phase)
            ConfigMode, ConfigSeed: begin
              setup_d.count = {3'(config_phase) + 3'd1, 5'd0};
            end
            ConfigP: begin
              if (!config_read && config_word == words_p_i - 1'b1) begin
                setup_d.bits_p = binary ? mode.m : element_bits(words_p_i, ram_rdata_i);
                setup_d.count  = {3'(ConfigN), 5'd0};
              end
            end
            ConfigN: begin
              if (!config_read && config_word == words_n_i - 1'b1) begin
                setup_d.bits_n = element_bits(words_n_i, ram_rdata_i);
                setup_d.count  = {3'(ConfigSeed), 5'd0};
              end
            end
            default: begin
              setup_d.state = loaded_i ? SetupDerive : SetupConst;
              setup_d.count = '0;
              setup_d.pc = '0;
              setup_d.cycle = '0;
              setup_d.repeats = '0;
            end
          endcase
        end

        SetupConst: begin
          setup_d.count = setup_q.count + 1'b1;
          if (const_last) begin
            setup_d.count = {1'b0, const_index + 3'd1, 4'd0};
            if (const_index == 3'(ConstItems - 1)) begin
              setup_d.state = SetupWait;
              setup_d.count = '0;
            end
          end
        end

        SetupDerive: begin
          setup_d.cycle = setup_q.cycle + 1'b1;
          if (setup_q.cycle == '0) begin
            setup_d.shift = 1'b0;
            setup_d.nonzero = 1'b0;
            setup_d.all_ones = 1'b1;
          end
          if (word_valid) begin
            setup_d.carry = word_sum[WordBits+1:WordBits];
            setup_d.shift = value_word[WordBits-1];
            setup_d.nonzero = setup_q.nonzero || (input_word != '0);
            setup_d.all_ones = (word == '0) ? (result_word == 64'hffff_ffff_ffff_fffd) :
                (setup_q.all_ones && result_word == '1);
            if (carryless && word == top_word && step.op inside {DeriveLoad, DeriveDouble}) begin
              setup_d.sign = result_word[top_bit];
            end
          end
          if (last_word && !carryless) begin
            unique case (step.op)
              DeriveLoad: setup_d.sign = 1'b0;
              DeriveAdd, DeriveDouble: setup_d.sign = sign_next;
              default: ;
            endcase
          end
          if (last_word && step.op == DeriveLoad && step.item == ItemA && !binary) begin
            setup_d.a_minus_3 = sign_next && setup_d.all_ones;
          end
          if (load_fail || modulus_fail) begin
            setup_d.invalid = 1'b1;
            setup_d.state   = SetupWait;
            setup_d.count   = '0;
          end else if (step.op == DeriveEnd) begin
            setup_d.state = SetupWait;
            setup_d.count = '0;
          end else if (derive_skip || setup_q.cycle == derive_cycles - 1'b1 ||
                       (step.op == DeriveModulus && !derive_ram)) begin
            setup_d.cycle   = '0;
            setup_d.repeats = setup_q.repeats + 1'b1;
            if (step.op != DeriveDouble || derive_skip ||
                setup_q.repeats == derive_repeats - 1'b1) begin
              setup_d.pc = setup_q.pc + 1'b1;
              setup_d.repeats = '0;
            end
          end
        end

        // The units raise their busy in the cycle after CfgStart at the latest
        default: begin
          if (setup_q.count < count_t'(2)) begin
            setup_d.count = setup_q.count + 1'b1;
          end else if (!mul_cfg_busy_i && !alu_cfg_busy_i) begin
            setup_d.state = SetupIdle;
            setup_d.done  = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
      setup_parity_q <= 1'b0;
    end else begin
      setup_q <= setup_d;
      setup_parity_q <= ^setup_d;
    end
  end

  assign done_o = setup_q.done;
  assign mismatch_o = setup_q.mismatch;
  assign invalid_o = setup_q.invalid;
  assign field_mode_o = mode.field_mode;
  assign a_minus_3_o = setup_q.a_minus_3;
  assign bits_p_o = setup_q.bits_p;
  assign bits_n_o = setup_q.bits_n;
  assign parity_error_o = (^setup_q != setup_parity_q);

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> setup_q.state == SetupIdle)
  else $error("curve set-up started while running");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && !loaded_i |->
                   words_p_i >= 4'd2 && words_n_i >= 4'd2 && 32'(words_p_i) <= MaxWords &&
                   32'(words_n_i) <= MaxWords)
  else $error("curve set-up with word counts out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_q.state == SetupDerive |->
                   setup_q.cycle <= derive_cycles)
  else $error("derivation pass overran its words");
`endif

endmodule
