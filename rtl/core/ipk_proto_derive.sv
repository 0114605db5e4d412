// Curve constants of a loaded table, derived word by word.
// We hold one value Y and one modulus M in flops and pass over them one 64-bit word a cycle,
// so every constant comes from loads, additions and doublings, with no multiplier and no divide.
// Y stays in [-M, M) with a separate sign, so a doubling subtracts M when Y is not negative and
// adds it otherwise, and only the pass that writes Y into the register file makes it canonical.
// On a binary field a doubling is a shift by x, folded by the polynomial when bit m - 1 was set.
// The body rules of the table are checked while it is read. An Edwards table has d in place of
// b, and its r3 gets 2 d R where a short-Weierstrass curve has 3 b R.
module ipk_proto_derive
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              start_i,
    input  logic              abort_i,
    input  curve_mode_t       mode_i,
    input  word_count_t       order_words_i,
    input  stage_addr_t       address_p_i,
    input  stage_addr_t       address_n_i,
    output logic              done_o,
    output logic              invalid_o,
    output logic              a_minus_3_o,
    output logic        [2:0] compare_bound_o,
    output logic              parity_error_o,

    // Staged table reads, data one cycle after the request
    output logic        ram_valid_o,
    output stage_addr_t ram_addr_o,
    input  word_t       ram_rdata_i,

    // Register file writes, one word a cycle
    output logic        wr_valid_o,
    output rf_addr_t    wr_register_o,
    output word_count_t wr_word_o,
    output word_t       wr_data_o
);

  localparam int unsigned ProgramBits = 5;
  localparam int unsigned RepeatBits = 11;
  localparam int unsigned CompareSteps = 7;

  // Curve constants in the register file, as the microcode expects them
  localparam rf_addr_t RegOneP = 5'd0;
  localparam rf_addr_t RegA = 5'd1;
  localparam rf_addr_t RegB = 5'd2;
  localparam rf_addr_t RegB3 = 5'd3;
  localparam rf_addr_t RegR2P = 5'd4;
  localparam rf_addr_t RegR2N = 5'd5;
  localparam rf_addr_t RegZ2 = 5'd11;
  localparam rf_addr_t RegS3 = 5'd31;

  typedef logic [ProgramBits-1:0] program_t;
  typedef logic [RepeatBits-1:0] repeat_t;

  typedef enum logic [2:0] {
    DeriveModulus,
    DeriveLoad,
    DeriveAdd,
    DeriveDouble,
    DeriveEmit,
    DeriveMatch,
    DeriveEnd
  } derive_op_e;

  typedef enum logic [2:0] {
    ItemP,
    ItemA,
    ItemB,
    ItemGx,
    ItemGy,
    ItemN,
    ItemOne,
    ItemZero
  } table_item_e;

  // Curve forms a step runs on
  typedef enum logic [1:0] {
    FormAny,
    FormPrime,
    FormWeierstrass,
    FormEdwards
  } step_form_e;

  typedef struct packed {
    derive_op_e  op;
    table_item_e item;
    rf_addr_t    target;
    logic        order;
    step_form_e  form;
  } derive_step_t;

  // Engine state, covered by one parity bit
  typedef struct packed {
    logic        running;
    logic        done;
    logic        invalid;
    logic        a_minus_3;
    logic [2:0]  compare_bound;
    program_t    pc;
    repeat_t     repeats;
    word_count_t cycle;
    logic        sign;
    logic [1:0]  carry;
    logic        shift;
    logic        nonzero;
    logic        all_ones;
    logic        same;
  } derive_t;

  derive_t derive_q, derive_d;
  logic derive_parity_q;

  logic binary;
  logic edwards;
  logic montgomery;
  word_count_t words_p;
  word_count_t words_n;

  assign binary = (mode_i.field_mode != FieldPrime);
  assign edwards = mode_i.edwards;
  assign montgomery = (mode_i.field_mode != FieldBinaryFast);
  assign words_p = mode_i.words_p;
  assign words_n = mode_i.words_n;

  // Program
  derive_step_t step;
  logic derive_ram;
  logic derive_words_extra;
  logic derive_wide;
  logic derive_repeat;
  word_count_t derive_words;
  word_count_t derive_cycles;
  repeat_t derive_repeats;
  stage_addr_t derive_base;
  logic derive_skip;

  function automatic derive_step_t program_step(program_t pc);
    derive_step_t s;
    s = '{op: DeriveEnd, item: ItemOne, target: '0, order: 1'b0, form: FormAny};
    unique case (pc)
      5'd0: s = '{DeriveModulus, ItemP, '0, 1'b0, FormAny};
      5'd1: s = '{DeriveLoad, ItemOne, '0, 1'b0, FormAny};
      5'd2: s = '{DeriveDouble, ItemOne, '0, 1'b0, FormAny};
      5'd3: s = '{DeriveEmit, ItemOne, RegOneP, 1'b0, FormAny};
      5'd4: s = '{DeriveDouble, ItemOne, '0, 1'b0, FormAny};
      5'd5: s = '{DeriveEmit, ItemOne, RegR2P, 1'b0, FormAny};
      5'd6: s = '{DeriveLoad, ItemA, '0, 1'b0, FormAny};
      5'd7: s = '{DeriveMatch, ItemB, '0, 1'b0, FormEdwards};
      5'd8: s = '{DeriveDouble, ItemA, '0, 1'b0, FormAny};
      5'd9: s = '{DeriveEmit, ItemA, RegA, 1'b0, FormAny};
      5'd10: s = '{DeriveLoad, ItemB, '0, 1'b0, FormAny};
      5'd11: s = '{DeriveDouble, ItemB, '0, 1'b0, FormAny};
      5'd12: s = '{DeriveEmit, ItemB, RegB, 1'b0, FormAny};
      // 3 b R, or 2 d R on an Edwards curve
      5'd13: s = '{DeriveLoad, ItemB, '0, 1'b0, FormPrime};
      5'd14: s = '{DeriveAdd, ItemB, '0, 1'b0, FormPrime};
      5'd15: s = '{DeriveAdd, ItemB, '0, 1'b0, FormWeierstrass};
      5'd16: s = '{DeriveDouble, ItemB, '0, 1'b0, FormPrime};
      5'd17: s = '{DeriveEmit, ItemB, RegB3, 1'b0, FormPrime};
      5'd18: s = '{DeriveLoad, ItemGx, '0, 1'b0, FormAny};
      5'd19: s = '{DeriveDouble, ItemGx, '0, 1'b0, FormAny};
      5'd20: s = '{DeriveEmit, ItemGx, RegZ2, 1'b0, FormAny};
      5'd21: s = '{DeriveLoad, ItemGy, '0, 1'b0, FormAny};
      5'd22: s = '{DeriveDouble, ItemGy, '0, 1'b0, FormAny};
      5'd23: s = '{DeriveEmit, ItemGy, RegS3, 1'b0, FormAny};
      5'd24: s = '{DeriveModulus, ItemN, '0, 1'b1, FormAny};
      5'd25: s = '{DeriveLoad, ItemOne, '0, 1'b1, FormAny};
      5'd26: s = '{DeriveDouble, ItemOne, '0, 1'b1, FormAny};
      5'd27: s = '{DeriveEmit, ItemOne, RegR2N, 1'b1, FormAny};
      // Compare bound of the ECDSA verification, p minus up to seven n
      5'd28: s = '{DeriveLoad, ItemP, '0, 1'b1, FormWeierstrass};
      5'd29: s = '{DeriveAdd, ItemZero, '0, 1'b1, FormWeierstrass};
      default: ;
    endcase
    return s;
  endfunction

  assign step = program_step(derive_q.pc);

  // A fast binary field has no Montgomery factor, so its doublings and 3 b are skipped. The
  // order's load reads its staged words and one more, the cofactor, and the words up to the
  // units' count of n stay zero. The compare bound runs over the wider of p and n.
  always_comb begin
    unique case (step.form)
      FormPrime: derive_skip = binary;
      FormWeierstrass: derive_skip = binary || edwards;
      FormEdwards: derive_skip = !edwards;
      default: derive_skip = 1'b0;
    endcase
    derive_skip |= !step.order && step.op == DeriveDouble && !montgomery;
  end

  assign derive_ram = (step.op inside {DeriveLoad, DeriveAdd, DeriveMatch} &&
                       !(step.item inside {ItemOne, ItemZero})) ||
      (step.op == DeriveModulus && !(binary && !step.order));
  assign derive_words_extra = (step.op == DeriveModulus) && step.order;
  assign derive_wide = step.order && (step.item inside {ItemP, ItemZero});
  assign derive_repeat = (step.op == DeriveDouble) ||
      (step.op == DeriveAdd && step.item == ItemZero);
  assign derive_words = derive_wide ? ((words_n > words_p) ? words_n : words_p) :
      (step.order && step.op == DeriveModulus) ? order_words_i :
      (step.order ? words_n : words_p);
  assign derive_cycles = derive_words + word_count_t'(derive_ram) +
      word_count_t'(derive_words_extra);
  assign derive_repeats = (step.op == DeriveAdd) ? repeat_t'(CompareSteps) :
      step.order ? repeat_t'({words_n, 7'd0}) : repeat_t'({words_p, 6'd0});

  always_comb begin
    unique case (step.item)
      ItemP:   derive_base = address_p_i;
      ItemA:   derive_base = address_p_i + stage_addr_t'(binary ? 0 : 1) * stage_addr_t'(words_p);
      ItemB:   derive_base = address_p_i + stage_addr_t'(binary ? 1 : 2) * stage_addr_t'(words_p);
      ItemGx:  derive_base = address_p_i + stage_addr_t'(binary ? 2 : 3) * stage_addr_t'(words_p);
      ItemGy:  derive_base = address_p_i + stage_addr_t'(binary ? 3 : 4) * stage_addr_t'(words_p);
      default: derive_base = address_n_i;
    endcase
  end

  // Value Y with its sign in derive_q, and modulus M
  elem_t value_q;
  elem_t modulus_q;
  word_count_t word;
  logic word_valid;
  logic last_word;
  logic cofactor_word;
  word_t value_word;
  word_t modulus_word;
  word_t input_word;

  assign word = derive_q.cycle - word_count_t'(derive_ram);
  assign word_valid = derive_q.running && !derive_skip &&
      (derive_q.cycle >= word_count_t'(derive_ram)) && (step.op != DeriveEnd) &&
      !(step.op == DeriveModulus && !derive_ram);
  assign last_word = word_valid && (word == derive_words - 1'b1);
  assign cofactor_word = word_valid && derive_words_extra && (word == derive_words);
  assign value_word = value_q[word*WordBits+:WordBits];
  assign modulus_word = modulus_q[word*WordBits+:WordBits];

  always_comb begin
    unique case (step.item)
      ItemOne: input_word = word_t'(word == '0);
      ItemZero: input_word = '0;
      ItemP: input_word = (word < words_p) ? ram_rdata_i : '0;
      default: input_word = ram_rdata_i;
    endcase
  end

  // Polynomial and the bits at and above m of a word
  elem_t polynomial;
  word_t high_mask;
  word_count_t top_word;
  logic [5:0] top_bit;

  always_comb begin
    polynomial = '0;
    polynomial[0] = 1'b1;
    polynomial[mode_i.k3] = 1'b1;
    if (mode_i.pentanomial) begin
      polynomial[mode_i.k2] = 1'b1;
      polynomial[mode_i.k1] = 1'b1;
    end
    if (32'(mode_i.m) < ElemBits) begin
      polynomial[mode_i.m] = 1'b1;
    end
  end

  assign top_word = word_count_t'((mode_i.m - 1'b1) >> 6);
  assign top_bit  = 6'(mode_i.m - 1'b1);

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
        high_a = derive_q.sign;
        subtract = !derive_q.sign;
      end
      DeriveDouble: begin
        operand_a = {value_word[WordBits-2:0], (word != '0) && derive_q.shift};
        high_a = value_word[WordBits-1];
        subtract = !derive_q.sign;
        add_modulus = derive_q.sign;
      end
      DeriveEmit, DeriveMatch: begin
        operand_a = value_word;
        high_a = derive_q.sign;
        add_modulus = derive_q.sign;
      end
      default: ;
    endcase
    operand_c = subtract ? ~modulus_word : (add_modulus ? modulus_word : '0);
    word_sum = (WordBits + 2)'(operand_a) + (WordBits + 2)'(operand_b) +
        (WordBits + 2)'(operand_c) + (WordBits + 2)'(word == '0 ? 2'(subtract) : derive_q.carry);
    if (carryless) begin
      operand_c   = (step.op == DeriveDouble && derive_q.sign) ? modulus_word : '0;
      result_word = operand_a ^ operand_b ^ operand_c;
    end else begin
      result_word = word_sum[WordBits-1:0];
    end
    sign_next = high_a ^ subtract ^ word_sum[WordBits];
  end

  // Body rules. A prime p is odd, has its top word nonzero and at least 128 bits. a, b, Gx and
  // Gy are below p or of degree below m, b is nonzero. n is odd with its top word nonzero, and h
  // is nonzero. An Edwards curve also needs a nonzero and a not equal to d, which the match
  // step tests on the canonical a against the words of d.
  logic load_fail;
  logic modulus_fail;
  logic match_fail;
  logic same_next;

  assign same_next  = ((word == '0) || derive_q.same) && (result_word == input_word);
  assign match_fail = (step.op == DeriveMatch) && last_word && same_next;

  always_comb begin
    load_fail = 1'b0;
    modulus_fail = 1'b0;
    if (step.op == DeriveLoad && step.item != ItemOne && step.form == FormAny) begin
      if (carryless) begin
        load_fail = word_valid && ((input_word & high_mask) != '0);
      end else begin
        load_fail = last_word && !sign_next;
      end
      if (step.item == ItemB || (step.item == ItemA && edwards)) begin
        load_fail = load_fail || (last_word && !derive_q.nonzero && input_word == '0);
      end
    end
    if (step.op == DeriveModulus && derive_ram) begin
      modulus_fail = (word_valid && word == '0 && !input_word[0]) ||
          (last_word && input_word == '0) || (cofactor_word && input_word == '0);
      if (!step.order) begin
        modulus_fail = modulus_fail || (last_word && words_p == 4'd2 && !input_word[WordBits-1]);
      end
    end
  end

  // Table reads and register writes
  assign ram_valid_o = derive_q.running && derive_ram && !derive_skip &&
      (derive_q.cycle < derive_cycles - 1'b1);
  assign ram_addr_o = derive_base + stage_addr_t'(derive_q.cycle);
  assign wr_valid_o = word_valid && (step.op == DeriveEmit);
  assign wr_register_o = step.target;
  assign wr_word_o = word;
  assign wr_data_o = result_word;

  // Datapath. Words of the order's modulus above wn are cleared for the wide passes.
  always_ff @(posedge clk_i) begin
    if (derive_q.running && step.op == DeriveModulus && step.order && derive_q.cycle == '0) begin
      modulus_q <= '0;
    end
    if (word_valid && !cofactor_word) begin
      unique case (step.op)
        DeriveModulus: modulus_q[word*WordBits+:WordBits] <= input_word;
        DeriveLoad: value_q[word*WordBits+:WordBits] <= input_word;
        DeriveAdd, DeriveDouble: value_q[word*WordBits+:WordBits] <= result_word;
        default: ;
      endcase
    end
    if (derive_q.running && step.op == DeriveModulus && binary && !step.order) begin
      modulus_q <= polynomial;
    end
  end

  // a - p ends in this word when a is -3, or -1 on an Edwards curve, whose flag then picks the
  // a = -1 formulas
  word_t low_word;

  assign low_word = edwards ? 64'hffff_ffff_ffff_ffff : 64'hffff_ffff_ffff_fffd;

  // Sequence
  always_comb begin
    derive_d = derive_q;
    derive_d.done = 1'b0;

    if (abort_i) begin
      derive_d.running = 1'b0;
    end else if (start_i) begin
      derive_d = '0;
      derive_d.running = 1'b1;
    end else if (derive_q.running) begin
      derive_d.cycle = derive_q.cycle + 1'b1;
      if (derive_q.cycle == '0) begin
        derive_d.shift = 1'b0;
        derive_d.nonzero = 1'b0;
        derive_d.all_ones = 1'b1;
      end
      if (word_valid) begin
        derive_d.carry = word_sum[WordBits+1:WordBits];
        derive_d.shift = value_word[WordBits-1];
        derive_d.nonzero = derive_q.nonzero || (input_word != '0);
        derive_d.all_ones = (word == '0) ? (result_word == low_word) :
            (derive_q.all_ones && result_word == '1);
        derive_d.same = same_next;
        if (carryless && word == top_word && step.op inside {DeriveLoad, DeriveDouble}) begin
          derive_d.sign = result_word[top_bit];
        end
      end
      if (last_word && !carryless) begin
        unique case (step.op)
          DeriveLoad: derive_d.sign = 1'b0;
          DeriveAdd, DeriveDouble: derive_d.sign = sign_next;
          default: ;
        endcase
      end
      if (last_word && step.op == DeriveAdd && step.item == ItemZero && !sign_next) begin
        derive_d.compare_bound = derive_q.compare_bound + 1'b1;
      end
      if (last_word && step.op == DeriveLoad && step.item == ItemA && !binary) begin
        derive_d.a_minus_3 = sign_next && derive_d.all_ones;
      end
      if (load_fail || modulus_fail || match_fail) begin
        derive_d.invalid = 1'b1;
        derive_d.running = 1'b0;
        derive_d.done = 1'b1;
      end else if (step.op == DeriveEnd) begin
        derive_d.running = 1'b0;
        derive_d.done = 1'b1;
      end else if (derive_skip || derive_q.cycle == derive_cycles - 1'b1 ||
                   (step.op == DeriveModulus && !derive_ram)) begin
        derive_d.cycle   = '0;
        derive_d.repeats = derive_q.repeats + 1'b1;
        if (!derive_repeat || derive_skip || derive_q.repeats == derive_repeats - 1'b1) begin
          derive_d.pc = derive_q.pc + 1'b1;
          derive_d.repeats = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_q <= '0;
      derive_parity_q <= 1'b0;
    end else begin
      derive_q <= derive_d;
      derive_parity_q <= ^derive_d;
    end
  end

  assign done_o = derive_q.done;
  assign invalid_o = derive_q.invalid;
  assign a_minus_3_o = derive_q.a_minus_3;
  assign compare_bound_o = derive_q.compare_bound;
  assign parity_error_o = (^derive_q != derive_parity_q);

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !derive_q.running)
  else $error("derivation started while running");
  assert property (@(posedge clk_i) disable iff (!rst_ni) derive_q.running |->
                   derive_q.cycle <= derive_cycles)
  else $error("derivation pass overran its words");
`endif

endmodule
