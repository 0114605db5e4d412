// Scalar register of one core.
// A secret scalar is held as two Boolean shares and read share by share, so no flop holds a
// scalar bit or a ladder select bit in the clear. A preparation draws t and a random offset X,
// forms B = t h n + X word by word with X rotating alongside, and splits B into Boolean shares.
// The secret load brings k in two Boolean shares, and one bit-serial pass then adds them to B
// and subtracts X with carries in shares, leaving k + t h n in shares, while two more shared
// chains in the same pass test k against n and zero. Each bit of the pass takes two cycles so
// that every masked AND registers its cross-domain terms. Verification keeps u1 and u2 in the
// banks. The exponent registers hold p - 2 and n - 2 for Fermat inversions, and p - 2 shifted
// right by one gives (p - 3) / 2 for Euler's criterion on an Edwards curve.
module ipk_proto_scalar
  import ipk_pkg::*;
#(
    parameter type cfg_t = ipk_pkg::cfg_wr_t,
    parameter type rng_rsp_t = ipk_pkg::rng_rsp_t,
    parameter type scalar_req_t = ipk_pkg::scalar_req_t,
    parameter type scalar_rsp_t = ipk_pkg::scalar_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    // Curve set-up bus
    input logic cfg_valid_i,
    input cfg_t cfg_i,

    // Chunk loads from ipk_proto
    input logic                         load_valid_i,
    input logic                         load_public_i,
    input logic                         load_bank_i,
    input logic                         load_cofactor_i,
    input logic   [ScalarChunkBits-1:0] load_chunk_i,
    input chunk_t                       load_data_i,
    input chunk_t                       load_mask_i,

    // Blinding preparation
    input  logic        blind_start_i,
    input  logic        rand_valid_i,
    output logic        rand_ready_o,
    input  rng_rsp_t    rand_i,
    output logic        blind_busy_o,
    output loop_count_t slots_o,
    output logic        parity_error_o,
    output logic        range_invalid_o,

    // Sequencer access
    input  scalar_req_t scalar_req_i,
    output scalar_rsp_t scalar_rsp_o
);

  localparam int unsigned ExponentBits = ElemBits;
  localparam int unsigned WindowCount = ExponentBits / WindowBits;
  localparam int unsigned BankWords = ScalarBits / WordBits;
  localparam int unsigned BlindWords = (MaxWords + 1) / 2 + 1;
  localparam int unsigned BlindBits = BlindWords * WordBits;
  localparam int unsigned WordIndexBits = $clog2(BankWords + 1);
  localparam int unsigned StepBits = $clog2(BlindBits);
  localparam int unsigned WordBitBits = $clog2(WordBits);
  localparam int unsigned KeyBits = MaxChunks * ChunkBits;
  localparam int unsigned FreshBits = 5;
  localparam int unsigned FreshSteps = WordBits / FreshBits;
  localparam int unsigned FreshCountBits = $clog2(FreshSteps);

  typedef logic [ScalarBits-1:0] bank_t;
  typedef logic [ExponentBits-1:0] exponent_t;
  typedef logic [WordIndexBits-1:0] word_index_t;
  typedef logic [StepBits-1:0] step_t;

  typedef enum logic [2:0] {
    PhaseIdle,
    PhaseDrawT,
    PhaseTimesH,
    PhaseTimesT,
    PhaseDrawMask,
    PhaseTail,
    PhaseConvert
  } phase_e;

  // Control state, covered by one parity bit
  // The bank word of the word index is held one-hot as well, because the binary index fanned
  // out to every word of the three banks through a buffer tree of twelve levels in layout.
  typedef struct packed {
    phase_e                     phase;
    logic                       prepared;
    word_count_t                words_n;
    word_index_t                word;
    step_t                      step;
    logic [ScalarChunkBits-1:0] chunk;
    loop_count_t                slots;
    logic                       combine;
    logic [FreshCountBits-1:0]  fresh_count;
    logic [BankWords-1:0]       word_select;
  } control_t;

  localparam control_t ControlReset = '{
      phase: PhaseIdle,
      word_select: BankWords'(1),
      default: '0
  };

  control_t ctrl_q, ctrl_d;
  logic parity_q;

  bank_t share0_q;
  bank_t share1_q;
  exponent_t exponent_p_q;
  exponent_t exponent_n_q;
  exponent_t order_q;
  logic [KeyBits-1:0] key0_q;
  logic [KeyBits-1:0] key1_q;
  logic [MaxWords-1:0] exponent_p_parity_q;
  logic [MaxWords-1:0] exponent_n_parity_q;
  logic exponent_error;
  logic borrow_p_q;
  logic borrow_n_q;
  scalar_rsp_t rsp_q, rsp_d;

  // Blinding data
  bank_t offset_q;
  logic offset_shift_q;
  logic [1:0] carry_share_q;
  logic [1:0] sum_carry_q;
  logic [1:0] order_borrow_q;
  logic [1:0] nonzero_q;
  logic [1:0] final_borrow_q;
  logic [1:0] final_nonzero_q;
  logic [1:0] sum_cross_q;
  logic [1:0] sum_carry_cross_q;
  logic [1:0] carry_cross_q;
  logic [1:0] borrow_cross_q;
  logic [1:0] nonzero_cross_q;
  logic [FreshBits*(FreshSteps-1)-1:0] fresh_q;
  logic [BlindBits-1:0] blind_q;
  word_t cofactor_q;
  logic shift_q;
  logic carry_q;
  logic order_carry_q;
  logic [LoopBits-1:0] product_bits_q;

  // Word counts of the curve
  word_count_t blind_words;
  word_index_t cofactor_words;
  word_index_t total_words;
  word_index_t draw_words;
  logic [ScalarChunkBits-1:0] last_chunk;

  assign blind_words = word_count_t'((ctrl_q.words_n + 1'b1) >> 1) + 1'b1;
  assign cofactor_words = word_index_t'(ctrl_q.words_n) + 1'b1;
  assign total_words = cofactor_words + word_index_t'(blind_words);
  assign draw_words = word_index_t'(blind_words) + total_words;
  assign last_chunk = ScalarChunkBits'((ctrl_q.words_n + 4'd3) >> 2) - 1'b1;

  // Word of a bank at the word select, read and written
  function automatic word_t bank_word(input bank_t bank, input logic [BankWords-1:0] select);
    word_t value;
    value = '0;
    for (int w = 0; w < BankWords; w++) begin
      value |= bank[w*WordBits+:WordBits] & {WordBits{select[w]}};
    end
    return value;
  endfunction

  function automatic bank_t bank_write(input bank_t bank, input logic [BankWords-1:0] select,
                                       input word_t value);
    bank_t written;
    written = bank;
    for (int w = 0; w < BankWords; w++) begin
      if (select[w]) written[w*WordBits+:WordBits] = value;
    end
    return written;
  endfunction

  // Word-serial shift and add
  // One word a cycle of acc = 2 acc + bit * addend. The top bit of each old word is kept for
  // the next word, and word 0 starts with no carry. While t h n is formed, the offset X rotates
  // left by one bit in the same pass and its old top bit is shifted into word 0 of the sum as
  // well, so the sum stays t h n + X modulo 2^(64 total_words) after every step.
  logic first_word;
  logic offset_top;
  logic shift_in;
  word_t offset_word;
  word_t acc_word;
  word_t addend_word;
  word_t order_word;
  logic [WordBits:0] order_sum;
  logic step_bit;
  logic [WordBits:0] acc_sum;
  word_t share0_word;
  word_t share1_word;

  assign first_word = (ctrl_q.word == '0);
  assign share0_word = bank_word(share0_q, ctrl_q.word_select);
  assign share1_word = bank_word(share1_q, ctrl_q.word_select);
  assign offset_word = bank_word(offset_q, ctrl_q.word_select);
  assign offset_top = offset_q[LoopBits'({total_words, 6'b0}-1'b1)];
  assign shift_in = first_word ? (ctrl_q.phase == PhaseTimesT) && offset_top : shift_q;

  // n = (n - 2) + 2, formed word by word from the exponent register
  always_comb begin
    order_word = '0;
    if (32'(ctrl_q.word) < MaxWords) begin
      order_word = exponent_n_q[ctrl_q.word*WordBits+:WordBits];
    end
    order_sum = {1'b0, order_word} + (first_word ? (WordBits + 1)'(2) :
                                                   (WordBits + 1)'(order_carry_q));
  end

  always_comb begin
    if (ctrl_q.phase == PhaseTimesH) begin
      acc_word = share0_word;
      step_bit = cofactor_q[ctrl_q.step[WordBitBits-1:0]];
      addend_word = order_sum[WordBits-1:0];
    end else begin
      acc_word = share1_word;
      step_bit = blind_q[ctrl_q.step];
      addend_word = share0_word;
    end
    acc_sum = {1'b0, acc_word[WordBits-2:0], shift_in} +
        {1'b0, addend_word & {WordBits{step_bit}}} + (WordBits + 1)'(!first_word && carry_q);
  end

  // Bit length of h n, the highest nonzero word read while t h n is formed
  function automatic logic [WordBitBits:0] word_bit_length(input word_t value);
    logic [WordBitBits:0] length;
    length = '0;
    for (int i = 0; i < WordBits; i++) begin
      if (value[i]) length = (WordBitBits + 1)'(i + 1);
    end
    return length;
  endfunction

  // Secret load and its tail, one chunk a cycle
  // A prepared load keeps the two shares of k beside the banks, without the words at and above
  // wn. An unprepared load writes its shares straight into the banks, and the tail clears the
  // chunks above them.
  logic secret_load;
  logic tail;
  logic [ScalarChunkBits-1:0] load_chunk;
  chunk_t load_share0;
  chunk_t load_share1;
  chunk_t key_keep;

  assign secret_load = load_valid_i && !load_public_i && !load_cofactor_i;
  assign tail = (ctrl_q.phase == PhaseTail);
  assign load_chunk = tail ? ctrl_q.chunk : load_chunk_i;
  assign load_share0 = tail ? '0 : load_mask_i;
  assign load_share1 = tail ? '0 : load_data_i;

  always_comb begin
    for (int lane = 0; lane < ChunkWords; lane++) begin
      key_keep[lane*WordBits+:WordBits] = {WordBits{
        {1'b0, load_chunk, 2'(lane)} < word_index_t'(ctrl_q.words_n)
      }};
    end
  end

  // Masked addition of k and subtraction of X, one bit in two cycles
  // Bit j of B is u0 in bank 1 and u1 in bank 0, and bit j of k is a0 and a1 in the key shares.
  // The sum k + B has its carry in two shares from 0, and we add ~X_j to it with a second
  // shared carry from 1. In the same pass k + ~n + 1 and the OR of the bits of k run on shared
  // carries, so only their one-bit verdict is ever formed in the clear. Each result share is
  // written back into the bank that held its own input share, so no bank flips by an unmasked
  // value.
  //
  // Every AND of two shared values is domain-oriented. In the cross cycle its two cross-domain
  // terms are XORed with the AND's own fresh bit and registered. In the combine cycle each
  // result share takes its own domain's term and its registered cross term, so no logic cone
  // holds both shares of a value before a register has masked them. The inputs of an AND must
  // not share a value, or its cross terms would see both shares of it, so the carry of k + B is
  // (a AND u) XOR (c AND (a XOR u)) and not c XOR ((a XOR c) AND (u XOR c)).
  localparam int unsigned BitBits = 6;

  logic [BitBits-1:0] bit_index;
  logic [LoopBits-1:0] global_bit;
  logic convert;
  logic convert_cross;
  logic convert_take;
  logic cross_step;
  logic convert_step;
  logic last_step;
  logic [FreshBits-1:0] fresh_bits;
  logic offset_bit;
  logic invert_bit;
  logic order_invert;
  logic [1:0] share_in;
  logic [1:0] key_in;
  logic [1:0] sum_in;
  logic [1:0] share_out;
  logic [1:0] sum_carry_out;
  logic [1:0] carry_out;
  logic [1:0] borrow_out;
  logic [1:0] nonzero_out;
  word_t share0_converted;
  word_t share1_converted;

  // Cross-domain terms of x AND y, each masked by the fresh bit: bit 0 goes to share 0
  function automatic logic [1:0] cross_terms(input logic [1:0] x, input logic [1:0] y,
                                             input logic fresh);
    return {(x[1] & y[0]) ^ fresh, (x[0] & y[1]) ^ fresh};
  endfunction

  // Result shares of x AND y from the registered cross terms
  function automatic logic [1:0] domain_and(input logic [1:0] x, input logic [1:0] y,
                                            input logic [1:0] terms);
    return {(x[1] & y[1]) ^ terms[1], (x[0] & y[0]) ^ terms[0]};
  endfunction

  assign bit_index = ctrl_q.step[BitBits-1:0];
  assign global_bit = LoopBits'({ctrl_q.word, bit_index});
  assign convert = (ctrl_q.phase == PhaseConvert);
  assign convert_cross = convert && !ctrl_q.combine;
  assign convert_take = convert_cross && (ctrl_q.fresh_count == '0);
  assign cross_step = convert_cross && (!convert_take || rand_valid_i);
  assign convert_step = convert && ctrl_q.combine;
  assign last_step = (bit_index == '1) && (ctrl_q.word == total_words - 1'b1);
  assign fresh_bits = convert_take ? rand_i.data[FreshBits-1:0] : fresh_q[FreshBits-1:0];
  assign offset_bit = offset_word[bit_index];
  assign invert_bit = !offset_bit;
  assign order_invert = (32'(global_bit) >= ExponentBits) || !order_q[global_bit];
  assign share_in = {share0_word[bit_index], share1_word[bit_index]};
  assign key_in = (32'(global_bit) < KeyBits) ? {key1_q[global_bit], key0_q[global_bit]} : '0;
  assign sum_in = key_in ^ share_in ^ sum_carry_q;

  // Cross cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_cross_q       <= '0;
      sum_carry_cross_q <= '0;
      carry_cross_q     <= '0;
      borrow_cross_q    <= '0;
      nonzero_cross_q   <= '0;
    end else if (clear_i) begin
      sum_cross_q       <= '0;
      sum_carry_cross_q <= '0;
      carry_cross_q     <= '0;
      borrow_cross_q    <= '0;
      nonzero_cross_q   <= '0;
    end else if (cross_step) begin
      sum_cross_q       <= cross_terms(key_in, share_in, fresh_bits[0]);
      sum_carry_cross_q <= cross_terms(sum_carry_q, key_in ^ share_in, fresh_bits[4]);
      carry_cross_q     <= cross_terms(sum_in, carry_share_q, fresh_bits[1]);
      borrow_cross_q    <= cross_terms(key_in, order_borrow_q, fresh_bits[2]);
      nonzero_cross_q   <= cross_terms(key_in, nonzero_q, fresh_bits[3]);
    end
  end

  // Combine cycle
  // k + B
  assign sum_carry_out = domain_and(
      key_in, share_in, sum_cross_q
  ) ^ domain_and(
      sum_carry_q, key_in ^ share_in, sum_carry_cross_q
  );

  // (k + B) + ~X + 1
  assign share_out = sum_in ^ {1'b0, invert_bit} ^ carry_share_q;
  assign carry_out = domain_and(
      sum_in, carry_share_q, carry_cross_q
  ) ^ ({2{invert_bit}} & (sum_in ^ carry_share_q));

  // k + ~n + 1 and the OR of k
  assign borrow_out = domain_and(
      key_in, order_borrow_q, borrow_cross_q
  ) ^ ({2{order_invert}} & (key_in ^ order_borrow_q));
  assign nonzero_out = key_in ^ nonzero_q ^ domain_and(key_in, nonzero_q, nonzero_cross_q);

  always_comb begin
    share0_converted = share0_word;
    share1_converted = share1_word;
    share0_converted[bit_index] = share_out[1];
    share1_converted[bit_index] = share_out[0];
  end

  // The verdict is formed from shares taken at the last step only, because the chain
  // registers hold the verdict of a prefix of k in every cycle of the pass
  assign range_invalid_o = (final_borrow_q[0] ^ final_borrow_q[1]) ||
      !(final_nonzero_q[0] ^ final_nonzero_q[1]);

  // Control
  logic take;
  logic last_word;

  assign take = rand_valid_i && rand_ready_o;
  assign rand_ready_o = (ctrl_q.phase == PhaseDrawT) || (ctrl_q.phase == PhaseDrawMask) ||
      convert_take;

  curve_mode_t cfg_mode;

  logic unused_mode;

  assign cfg_mode = curve_mode_t'(cfg_i.data[$bits(curve_mode_t)-1:0]);
  assign unused_mode = ^{cfg_mode.field_mode, cfg_mode.words_p, cfg_mode.m, cfg_mode.k1,
                         cfg_mode.k2, cfg_mode.k3, cfg_mode.pentanomial, cfg_mode.edwards};

  always_comb begin
    ctrl_d = ctrl_q;
    last_word = 1'b0;
    if (cfg_valid_i && cfg_i.sel == CfgMode) begin
      ctrl_d.words_n = cfg_mode.words_n;
    end

    unique case (ctrl_q.phase)
      PhaseIdle: begin
        if (blind_start_i) begin
          ctrl_d.phase = PhaseDrawT;
          ctrl_d.prepared = 1'b0;
          ctrl_d.word = '0;
          ctrl_d.slots = '0;
        end else if (secret_load && load_chunk_i == last_chunk) begin
          ctrl_d.step = '0;
          if (ctrl_q.prepared) begin
            ctrl_d.phase = PhaseConvert;
            ctrl_d.combine = 1'b0;
            ctrl_d.fresh_count = '0;
          end else if (load_chunk_i != ScalarChunkBits'(ScalarChunks - 1)) begin
            ctrl_d.phase = PhaseTail;
            ctrl_d.chunk = load_chunk_i + 1'b1;
          end
        end
      end
      PhaseDrawT: begin
        if (take) begin
          ctrl_d.word = ctrl_q.word + 1'b1;
          if (ctrl_q.word == draw_words - 1'b1) begin
            ctrl_d.phase = PhaseTimesH;
            ctrl_d.word  = '0;
            ctrl_d.step  = step_t'(WordBits - 1);
          end
        end
      end
      PhaseTimesH, PhaseTimesT: begin
        last_word = (ctrl_q.phase == PhaseTimesH) ? (ctrl_q.word == cofactor_words - 1'b1) :
            (ctrl_q.word == total_words - 1'b1);
        ctrl_d.word = last_word ? '0 : ctrl_q.word + 1'b1;
        if (last_word) begin
          ctrl_d.step = ctrl_q.step - 1'b1;
          if (ctrl_q.step == '0) begin
            if (ctrl_q.phase == PhaseTimesH) begin
              ctrl_d.phase = PhaseTimesT;
              ctrl_d.step  = step_t'({blind_words, 6'b0} - 1'b1);
            end else begin
              ctrl_d.phase = PhaseDrawMask;
            end
          end
        end
      end
      PhaseDrawMask: begin
        if (take) begin
          ctrl_d.word = ctrl_q.word + 1'b1;
          if (ctrl_q.word == total_words - 1'b1) begin
            ctrl_d.phase = PhaseIdle;
            ctrl_d.word = '0;
            ctrl_d.prepared = 1'b1;
            ctrl_d.slots = product_bits_q + loop_count_t'({blind_words, 6'b0});
          end
        end
      end
      PhaseTail: begin
        ctrl_d.chunk = ctrl_q.chunk + 1'b1;
        if (ctrl_q.chunk == ScalarChunkBits'(ScalarChunks - 1)) begin
          ctrl_d.phase = PhaseIdle;
          ctrl_d.chunk = '0;
        end
      end
      PhaseConvert: begin
        if (cross_step) begin
          ctrl_d.combine = 1'b1;
        end
        if (convert_step) begin
          ctrl_d.combine = 1'b0;
          ctrl_d.fresh_count = (ctrl_q.fresh_count == FreshCountBits'(FreshSteps - 1)) ? '0 :
              ctrl_q.fresh_count + 1'b1;
          ctrl_d.step = ctrl_q.step + 1'b1;
          if (bit_index == '1) begin
            ctrl_d.step = '0;
            ctrl_d.word = ctrl_q.word + 1'b1;
            if (ctrl_q.word == total_words - 1'b1) begin
              ctrl_d.phase = PhaseIdle;
              ctrl_d.prepared = 1'b0;
              ctrl_d.word = '0;
            end
          end
        end
      end
      default: begin
        ctrl_d = ctrl_q;
      end
    endcase
    ctrl_d.word_select = BankWords'(1) << ctrl_d.word[WordIndexBits-2:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q   <= ControlReset;
      parity_q <= ^ControlReset;
    end else if (clear_i) begin
      ctrl_q   <= ControlReset;
      parity_q <= ^ControlReset;
    end else begin
      ctrl_q   <= ctrl_d;
      parity_q <= ^ctrl_d;
    end
  end

  assign parity_error_o = ((^ctrl_q) != parity_q) || exponent_error;
  assign blind_busy_o = (ctrl_q.phase != PhaseIdle);
  assign slots_o = ctrl_q.slots;

  // Blinding datapath
  // After the rw words of t, the draw gives X word by word, into the offset and into bank 1 as
  // the start of the sum.
  logic arithmetic;
  logic draw_offset;
  logic [WordIndexBits-2:0] offset_index;
  word_t offset_rotated;

  assign arithmetic = (ctrl_q.phase == PhaseTimesH) || (ctrl_q.phase == PhaseTimesT);
  assign draw_offset = (ctrl_q.word >= word_index_t'(blind_words));
  assign offset_index = (WordIndexBits - 1)'(ctrl_q.word - word_index_t'(blind_words));
  assign offset_rotated = {offset_word[WordBits-2:0], first_word ? offset_top : offset_shift_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offset_q       <= '0;
      offset_shift_q <= 1'b0;
      carry_share_q  <= 2'b01;
      sum_carry_q    <= 2'b00;
      fresh_q        <= '0;
    end else if (clear_i) begin
      offset_q       <= '0;
      offset_shift_q <= 1'b0;
      carry_share_q  <= 2'b01;
      sum_carry_q    <= 2'b00;
      fresh_q        <= '0;
    end else begin
      if (ctrl_q.phase == PhaseIdle && blind_start_i) begin
        offset_q <= '0;
      end
      if (ctrl_q.phase == PhaseDrawT && take && draw_offset) begin
        offset_q[offset_index*WordBits+:WordBits] <= rand_i.data;
      end
      if (ctrl_q.phase == PhaseTimesT) begin
        offset_q <= bank_write(offset_q, ctrl_q.word_select, offset_rotated);
        offset_shift_q <= offset_word[WordBits-1];
      end

      if (!convert) begin
        carry_share_q <= 2'b01;
        sum_carry_q   <= 2'b00;
      end else begin
        if (cross_step) begin
          fresh_q <= convert_take ? rand_i.data[FreshBits*FreshSteps-1:FreshBits] :
              fresh_q >> FreshBits;
        end
        if (convert_step) begin
          carry_share_q <= carry_out;
          sum_carry_q   <= sum_carry_out;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      blind_q        <= '0;
      cofactor_q     <= '0;
      shift_q        <= 1'b0;
      carry_q        <= 1'b0;
      order_carry_q  <= 1'b0;
      product_bits_q <= '0;
    end else if (clear_i) begin
      blind_q        <= '0;
      cofactor_q     <= '0;
      shift_q        <= 1'b0;
      carry_q        <= 1'b0;
      order_carry_q  <= 1'b0;
      product_bits_q <= '0;
    end else begin
      if (load_valid_i && load_cofactor_i && load_chunk_i == '0) begin
        cofactor_q <= load_data_i[WordBits-1:0];
      end
      if (ctrl_q.phase == PhaseIdle && blind_start_i) begin
        blind_q <= '0;
        product_bits_q <= '0;
      end
      if (ctrl_q.phase == PhaseDrawT && take && !draw_offset) begin
        blind_q[ctrl_q.word[WordIndexBits-2:0]*WordBits+:WordBits] <= rand_i.data;
      end
      if (arithmetic) begin
        shift_q <= acc_word[WordBits-1];
        carry_q <= acc_sum[WordBits];
        order_carry_q <= order_sum[WordBits];
      end
      if (ctrl_q.phase == PhaseTimesT && share0_word != '0) begin
        product_bits_q <= LoopBits'({ctrl_q.word, 6'b0}) + LoopBits'(word_bit_length(share0_word));
      end
    end
  end

  // Share banks
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share0_q <= '0;
      share1_q <= '0;
    end else if (clear_i) begin
      share0_q <= '0;
      share1_q <= '0;
    end else if (ctrl_q.phase == PhaseIdle && blind_start_i) begin
      share0_q <= '0;
      share1_q <= '0;
    end else if (ctrl_q.phase == PhaseTimesH) begin
      share0_q <= bank_write(share0_q, ctrl_q.word_select, acc_sum[WordBits-1:0]);
    end else if (ctrl_q.phase == PhaseTimesT) begin
      share1_q <= bank_write(share1_q, ctrl_q.word_select, acc_sum[WordBits-1:0]);
    end else if (ctrl_q.phase == PhaseDrawT && take && draw_offset) begin
      share1_q[offset_index*WordBits+:WordBits] <= rand_i.data;
    end else if (ctrl_q.phase == PhaseDrawMask && take) begin
      share0_q <= bank_write(share0_q, ctrl_q.word_select, rand_i.data);
      share1_q <= bank_write(share1_q, ctrl_q.word_select, share1_word ^ rand_i.data);
    end else if ((secret_load && !ctrl_q.prepared) || tail) begin
      share0_q[load_chunk*ChunkBits+:ChunkBits] <= load_share0;
      share1_q[load_chunk*ChunkBits+:ChunkBits] <= load_share1;
    end else if (convert_step) begin
      share0_q <= bank_write(share0_q, ctrl_q.word_select, share0_converted);
      share1_q <= bank_write(share1_q, ctrl_q.word_select, share1_converted);
    end else if (load_valid_i && load_public_i && !load_cofactor_i) begin
      if (load_bank_i) begin
        share1_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_data_i;
      end else begin
        share0_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_data_i;
      end
    end
  end

  // Shares of k and the range chains
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key0_q <= '0;
      key1_q <= '0;
      order_borrow_q <= 2'b01;
      nonzero_q <= 2'b00;
      final_borrow_q <= 2'b01;
      final_nonzero_q <= 2'b00;
    end else if (clear_i || (ctrl_q.phase == PhaseIdle && blind_start_i)) begin
      key0_q <= '0;
      key1_q <= '0;
      order_borrow_q <= 2'b01;
      nonzero_q <= 2'b00;
      final_borrow_q <= 2'b01;
      final_nonzero_q <= 2'b00;
    end else if (secret_load && ctrl_q.prepared) begin
      key0_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_data_i & key_keep;
      key1_q[load_chunk_i*ChunkBits+:ChunkBits] <= load_mask_i & key_keep;
    end else if (convert_step) begin
      order_borrow_q <= borrow_out;
      nonzero_q <= nonzero_out;
      if (last_step) begin
        final_borrow_q  <= borrow_out;
        final_nonzero_q <= nonzero_out;
      end
    end
  end

  // Inversion exponents
  // Words of p and n arrive in ascending order, so one borrow flop per modulus forms
  // p - 2 and n - 2 as they pass. Word 0 subtracts 2 and starts the chain.
  word_t cfg_word;
  logic [WordBits:0] difference;
  logic cfg_p;
  logic cfg_n;
  logic borrow_in;

  assign cfg_p = cfg_valid_i && cfg_i.sel == CfgModP;
  assign cfg_n = cfg_valid_i && cfg_i.sel == CfgModN;
  assign cfg_word = cfg_i.data;
  assign borrow_in = (cfg_i.sel == CfgModP) ? borrow_p_q : borrow_n_q;

  always_comb begin
    if (cfg_i.index == '0) begin
      difference = {1'b0, cfg_word} - (WordBits + 1)'(2);
    end else begin
      difference = {1'b0, cfg_word} - (WordBits + 1)'(borrow_in);
    end
  end

  // A set-up word is written into the exponent a cycle after it arrives, so that its word
  // parity is formed from a register and not behind the staging RAM read and the subtraction.
  // The borrow still follows the words as they arrive.
  logic stage_p_q;
  logic stage_n_q;
  word_count_t stage_index_q;
  word_t stage_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exponent_p_q <= '0;
      exponent_n_q <= '0;
      order_q <= '0;
      exponent_p_parity_q <= '0;
      exponent_n_parity_q <= '0;
      borrow_p_q <= 1'b0;
      borrow_n_q <= 1'b0;
      stage_p_q <= 1'b0;
      stage_n_q <= 1'b0;
      stage_index_q <= '0;
      stage_word_q <= '0;
    end else if (clear_i) begin
      exponent_p_q <= '0;
      exponent_n_q <= '0;
      order_q <= '0;
      exponent_p_parity_q <= '0;
      exponent_n_parity_q <= '0;
      borrow_p_q <= 1'b0;
      borrow_n_q <= 1'b0;
      stage_p_q <= 1'b0;
      stage_n_q <= 1'b0;
      stage_index_q <= '0;
      stage_word_q <= '0;
    end else begin
      stage_p_q <= cfg_p;
      stage_n_q <= cfg_n;
      if (cfg_p || cfg_n) begin
        stage_index_q <= cfg_i.index;
        stage_word_q  <= difference[WordBits-1:0];
      end
      if (cfg_p) begin
        borrow_p_q <= difference[WordBits];
      end
      if (cfg_n) begin
        borrow_n_q <= difference[WordBits];
        order_q[cfg_i.index*WordBits+:WordBits] <= cfg_word;
      end

      if (stage_p_q) begin
        exponent_p_q[stage_index_q*WordBits+:WordBits] <= stage_word_q;
        exponent_p_parity_q[stage_index_q] <= ^stage_word_q;
      end
      if (stage_n_q) begin
        exponent_n_q[stage_index_q*WordBits+:WordBits] <= stage_word_q;
        exponent_n_parity_q[stage_index_q] <= ^stage_word_q;
      end

      // A mode write starts a new curve and drops a word still in the stage
      if (cfg_valid_i && cfg_i.sel == CfgMode) begin
        exponent_p_q <= '0;
        exponent_n_q <= '0;
        order_q <= '0;
        exponent_p_parity_q <= '0;
        exponent_n_parity_q <= '0;
      end
    end
  end

  // Word parity of the inversion exponents
  always_comb begin
    exponent_error = 1'b0;
    for (int word = 0; word < MaxWords; word++) begin
      exponent_error |= (^exponent_p_q[word*WordBits+:WordBits]) != exponent_p_parity_q[word];
      exponent_error |= (^exponent_n_q[word*WordBits+:WordBits]) != exponent_n_parity_q[word];
    end
  end

  // Bit access
  logic [LoopBits-1:0] index;
  logic [LoopBits-1:0] index_next;
  logic next_valid;
  logic window_valid;
  logic [WindowBits:0] window_wide;
  logic [WindowBits-1:0] window_p;
  logic [WindowBits-1:0] window_half;
  logic [WindowBits-1:0] window_n;
  logic [ExponentBits:0] exponent_p_wide;

  assign index = scalar_req_i.index;
  assign index_next = index + 1'b1;
  assign next_valid = (index != '1);
  assign window_valid = (32'(index) < WindowCount);

  // One bit past the window, zero above the top word, gives the window of (p - 2) >> 1 as well
  assign exponent_p_wide = {1'b0, exponent_p_q};
  assign window_wide = window_valid ? exponent_p_wide[index*WindowBits+:WindowBits+1] : '0;
  assign window_p = window_wide[WindowBits-1:0];
  assign window_half = window_wide[WindowBits:1];
  assign window_n = window_valid ? exponent_n_q[index*WindowBits+:WindowBits] : '0;

  always_comb begin
    rsp_d = '0;
    unique case (scalar_req_i.mode)
      ScalarBit: begin
        rsp_d.share0 = share0_q[index];
        rsp_d.share1 = share1_q[index];
      end
      ScalarLadder: begin
        rsp_d.share0 = share0_q[index] ^ (next_valid && share0_q[index_next]);
        rsp_d.share1 = share1_q[index] ^ (next_valid && share1_q[index_next]);
      end
      PublicPair: begin
        rsp_d.public_bits = WindowBits'({share1_q[index], share0_q[index]});
      end
      ExponentP: begin
        rsp_d.public_bits = window_p;
      end
      ExponentN: begin
        rsp_d.public_bits = window_n;
      end
      ExponentHalfP: begin
        rsp_d.public_bits = window_half;
      end
      default: begin
        rsp_d = '0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= rsp_d;
    end
  end

  assign scalar_rsp_o = rsp_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid_i && (cfg_i.sel inside {
                   CfgModP, CfgModN}) |-> 32'(cfg_i.index) < MaxWords)
  else $error("modulus word index out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid_i |-> !$isunknown(
      {load_public_i, load_bank_i, load_cofactor_i, load_chunk_i}
  ))
  else $error("scalar load with unknown control");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blind_start_i |-> !stage_n_q)
  else $error("blinding started before the last word of n reached the exponent");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blind_start_i |-> !blind_busy_o)
  else $error("blinding started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_valid_i |-> !blind_busy_o)
  else $error("scalar load while the blinding runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) blind_busy_o |-> !(cfg_valid_i && (
      cfg_i.sel inside {CfgMode, CfgModN})))
  else $error("curve set-up while the blinding runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !parity_error_o |->
                   ctrl_q.word_select == BankWords'(1) << ctrl_q.word[WordIndexBits-2:0])
  else $error("word select differs from the word index");

  // A prepared secret load must bring its chunks in ascending order from chunk 0
  logic [ScalarChunkBits:0] expected_chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_chunk_q <= '0;
    end else if (clear_i || blind_start_i) begin
      expected_chunk_q <= '0;
    end else if (secret_load) begin
      expected_chunk_q <= {1'b0, load_chunk_i} + 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) secret_load && ctrl_q.prepared |->
                   {1'b0, load_chunk_i} == expected_chunk_q)
  else $error("secret load chunks out of order");
  assert property (@(posedge clk_i) disable iff (!rst_ni) secret_load && ctrl_q.prepared |->
                   32'(load_chunk_i) < MaxChunks)
  else $error("prepared secret load past the chunks of an element");
`endif

endmodule
