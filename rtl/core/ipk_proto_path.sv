// Data paths of the job controller.
// From the control register and the current step we form the operand addresses in the staging
// bank, the copy command, the secret scalar load and the result store, and we steer every
// staging and register-file access of the core. Key slot words also pass through here, one at a
// time, in both directions. A masked step keeps its secret in two registers, the value XOR a
// mask and the mask, and a key word is masked or unmasked right at the key port.
module ipk_proto_path
  import ipk_pkg::*;
  import ipk_proto_pkg::*;
#(
    parameter type ctrl_t = ipk_proto_pkg::ctrl_t,
    parameter type step_t = ipk_pkg::step_t,
    parameter type cmd_t = ipk_pkg::copy_cmd_t,
    parameter type rf_rd_req_t = ipk_pkg::rf_rd_req_t,
    parameter type rf_wr_t = ipk_pkg::rf_wr_t,
    parameter type key_req_t = ipk_pkg::key_req_t,
    parameter type key_rsp_t = ipk_pkg::key_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Controller
    input ctrl_t       ctrl_i,
    input step_t       step_i,
    input field_mode_e field_mode_i,
    input bit_length_t bits_p_i,
    input bit_length_t bits_n_i,

    // Operand geometry
    output stage_addr_t       address_p_o,
    output stage_addr_t       address_n_o,
    output word_count_t       step_chunks_o,
    output cmd_t              copy_cmd_o,
    output logic        [6:0] cofactor_bits_o,

    // Register file stream steps
    input logic         stream_read_i,
    input logic         stream_data_i,
    input chunk_index_t stream_chunk_i,

    // Secret scalar load and result store
    output logic                         secret_last_o,
    output logic                         scalar_load_o,
    output logic   [ScalarChunkBits-1:0] scalar_chunk_o,
    output chunk_t                       mask_o,
    output logic                         store_last_o,

    // Key slots
    output logic     key_req_valid_o,
    input  logic     key_req_ready_i,
    output key_req_t key_req_o,
    input  logic     key_rsp_valid_i,
    input  key_rsp_t key_rsp_i,
    output logic     key_take_o,
    output logic     key_read_o,
    output logic     key_answer_o,
    output logic     key_last_word_o,
    output logic     key_settled_o,

    // Accesses of the set-up, random fill and copy engines
    input logic         setup_ram_valid_i,
    input stage_addr_t  setup_ram_addr_i,
    input logic         setup_wr_valid_i,
    input rf_wr_t       setup_wr_i,
    input logic         random_ram_valid_i,
    input stage_addr_t  random_ram_addr_i,
    input logic         random_wr_valid_i,
    input rf_wr_t       random_wr_i,
    input logic         copy_ram_valid_i,
    input stage_addr_t  copy_ram_addr_i,
    input logic         copy_mask_read_i,
    input chunk_index_t copy_mask_chunk_i,
    input logic         copy_wr_valid_i,
    input rf_wr_t       copy_wr_i,

    // Staging RAM and register file
    output logic        core_ram_valid_o,
    output logic        core_ram_write_o,
    output stage_addr_t core_ram_addr_o,
    output word_t       core_ram_wdata_o,
    output logic        host_rd_valid_o,
    output rf_rd_req_t  host_rd_o,
    input  chunk_t      host_rd_data_i,
    output logic        host_wr_valid_o,
    output rf_wr_t      host_wr_o
);

  stage_addr_t address_p;
  stage_addr_t address_n;
  stage_addr_t address_g;
  stage_addr_t address_operand;
  stage_addr_t address_edwards_r;
  word_count_t chunks_p;
  word_count_t chunks_n;
  word_count_t chunks_low;
  word_count_t chunks_work;
  word_count_t step_chunks;
  bit_length_t digest_shift;

  assign address_p = StageCurveAddr + stage_addr_t'(1);
  // A binary table has no p, so G and n come one element earlier
  assign address_n = address_p + stage_addr_t'(ctrl_i.words_p) *
      ((field_mode_i == FieldPrime) ? stage_addr_t'(5) : stage_addr_t'(4));
  assign address_g = address_p + stage_addr_t'(ctrl_i.words_p) *
      ((field_mode_i == FieldPrime) ? stage_addr_t'(3) : stage_addr_t'(2));
  assign chunks_p = (ctrl_i.words_p + word_count_t'(3)) >> 2;
  assign chunks_n = (ctrl_i.words_n + word_count_t'(3)) >> 2;
  // A loaded curve's units work mod n in max(wp, wn) words, so every register of an order value
  // is read, loaded and tested in the larger chunk count, and a copy clears the chunks above
  // the smaller one. A ROM curve has wp = wn, so nothing changes there.
  assign chunks_low = (chunks_p < chunks_n) ? chunks_p : chunks_n;
  assign chunks_work = (chunks_p > chunks_n) ? chunks_p : chunks_n;
  // A public load of h takes the one chunk that the cofactor copy writes whole
  assign step_chunks = ((step_i.kind == StepKindCofactor) ||
                        (step_i.kind == StepKindScalar && step_i.operand == StepOperandCofactor)) ?
      word_count_t'(1) : step_i.order ? chunks_work : chunks_p;
  assign digest_shift = (ctrl_i.digest_bits > 16'(bits_n_i)) ?
      bit_length_t'(ctrl_i.digest_bits - 16'(bits_n_i)) : '0;

  // EdDSA operands: k, S, then R and A
  assign address_edwards_r = StageOperandAddr + stage_addr_t'(ctrl_i.words_n) * stage_addr_t'(2);

  always_comb begin
    unique case (step_i.operand)
      StepOperandEdwardsS: address_operand = StageOperandAddr + stage_addr_t'(ctrl_i.words_n);
      StepOperandEdwardsRx: address_operand = address_edwards_r;
      StepOperandEdwardsRy: address_operand = address_edwards_r + stage_addr_t'(ctrl_i.words_p);
      StepOperandEdwardsAx:
      address_operand = address_edwards_r + stage_addr_t'(ctrl_i.words_p) * stage_addr_t'(2);
      StepOperandEdwardsAy:
      address_operand = address_edwards_r + stage_addr_t'(ctrl_i.words_p) * stage_addr_t'(3);
      StepOperandR: address_operand = StageOperandAddr + stage_addr_t'(ctrl_i.digest_words);
      StepOperandS:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_i.digest_words) +
          stage_addr_t'(ctrl_i.words_n);
      StepOperandQx:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_i.digest_words) +
          stage_addr_t'(ctrl_i.words_n) * stage_addr_t'(2);
      StepOperandQy:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_i.digest_words) +
          stage_addr_t'(ctrl_i.words_n) * stage_addr_t'(2) + stage_addr_t'(ctrl_i.words_p);
      StepOperandN: address_operand = address_n;
      StepOperandPointY: address_operand = StageOperandAddr + stage_addr_t'(ctrl_i.words_p);
      StepOperandScalarAfterPoint:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_i.words_p) * stage_addr_t'(2);
      StepOperandResultX: address_operand = StageResultAddr;
      StepOperandResultY: address_operand = StageResultAddr + stage_addr_t'(ctrl_i.words_p);
      StepOperandCofactor: address_operand = address_n + stage_addr_t'(ctrl_i.words_n);
      StepOperandResultS: address_operand = StageResultAddr + stage_addr_t'(ctrl_i.words_n);
      StepOperandGx: address_operand = address_g;
      StepOperandGy: address_operand = address_g + stage_addr_t'(ctrl_i.words_p);
      default: address_operand = StageOperandAddr;
    endcase
  end

  // Copy command
  cmd_t copy_cmd;

  always_comb begin
    copy_cmd = '0;
    copy_cmd.src = address_operand;
    copy_cmd.dst = step_i.dst;
    copy_cmd.top_bits = 7'd64;
    copy_cmd.compare = 1'b1;
    copy_cmd.clear_chunk = chunk_index_t'(chunks_low);
    copy_cmd.clear_count = 2'(chunks_work - chunks_low);
    unique case (step_i.operand)
      StepOperandDigest: begin
        copy_cmd.words = ctrl_i.words_n;
        copy_cmd.in_words = ctrl_i.digest_words;
        copy_cmd.top_bits = (ctrl_i.digest_bits[5:0] == '0) ? 7'd64 :
            {1'b0, ctrl_i.digest_bits[5:0]};
        copy_cmd.word_shift = word_count_t'(digest_shift >> 6);
        copy_cmd.bit_shift = digest_shift[5:0];
        copy_cmd.compare = 1'b0;
      end
      StepOperandR, StepOperandS, StepOperandScalarFirst, StepOperandScalarAfterPoint,
          StepOperandEdwardsS: begin
        copy_cmd.words = ctrl_i.words_n;
        copy_cmd.in_words = ctrl_i.words_n;
        copy_cmd.modulus = address_n;
      end
      StepOperandCofactor: begin
        copy_cmd.words = word_count_t'(1);
        copy_cmd.in_words = word_count_t'(1);
        copy_cmd.compare = 1'b0;
      end
      StepOperandN: begin
        copy_cmd.words = ctrl_i.words_n;
        copy_cmd.in_words = ctrl_i.words_n;
        copy_cmd.modulus = address_p;
      end
      // A binary coordinate must have degree below m
      default: begin
        copy_cmd.words = ctrl_i.words_p;
        copy_cmd.in_words = ctrl_i.words_p;
        copy_cmd.modulus = address_p;
        copy_cmd.power = (field_mode_i != FieldPrime);
        copy_cmd.degree = bits_p_i;
      end
    endcase
    // A masked copy leaves the range check to the scalar register
    if (step_i.bank) begin
      copy_cmd.compare = 1'b0;
    end
  end

  // Secret scalar load: mask chunk j, then scalar chunk j, loaded as two shares
  logic secret_last;
  logic scalar_chunk_load;
  logic scalar_load;
  logic [ScalarChunkBits-1:0] scalar_chunk;
  chunk_t mask_q;
  logic secret_mask_read;

  assign secret_mask_read = step_i.bank && !ctrl_i.count[0] &&
      (ctrl_i.count < count_t'({chunks_work, 1'b0}));
  assign secret_last = (ctrl_i.state == StSecret) &&
      (ctrl_i.count == count_t'({chunks_work, 1'b0}));
  assign scalar_chunk_load = (ctrl_i.state == StSecret) && !ctrl_i.count[0] && (ctrl_i.count != '0);
  assign scalar_load = (stream_data_i && (step_i.kind inside {StepKindScalar, StepKindCofactor})) ||
      scalar_chunk_load;
  assign scalar_chunk = (ctrl_i.state == StSecret) ?
      ScalarChunkBits'((ctrl_i.count >> 1) - 1'b1) : ScalarChunkBits'(ctrl_i.count - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (ctrl_i.state == StSecret && ctrl_i.count[0]) begin
      mask_q <= step_i.bank ? host_rd_data_i : '0;
    end else if (ctrl_i.state != StSecret) begin
      mask_q <= '0;
    end
  end

  // Result stores, one word a cycle from the register file into the result area
  word_count_t store_words;
  logic store_last;
  word_count_t store_word;

  assign store_words = step_i.order ? ctrl_i.words_n : ctrl_i.words_p;
  assign store_last  = (ctrl_i.state == StStore) && (ctrl_i.count == count_t'(store_words));
  assign store_word  = word_count_t'(ctrl_i.count - 1'b1);

  // Key slot reads and writes, one word at a time, and the commit
  // A write reads the word and then its mask, and a masked read reads the mask before it asks
  // for the key word. The mask read by a write arrives in the first cycle of its request.
  // A write whose word is held in the clear (a drawn d) reads the mask first instead, and its
  // word is masked as it arrives, so both registers hold shares.
  word_t key_word_q;
  word_t key_mask_q;
  word_t key_value_word;
  word_t key_mask_word;
  word_t key_lane;
  logic  key_mask_read;
  logic  key_unmasked;
  logic  key_mask_arrives_q;
  logic  key_take;
  logic  key_last_word;
  logic  key_settled;
  logic  key_read;
  logic  key_answer;

  assign key_read = (step_i.kind == StepKindKeyRead);
  assign key_lane = host_rd_data_i[ctrl_i.count[1:0]*WordBits+:WordBits];
  assign key_mask_read = (ctrl_i.state == StKey) && (ctrl_i.key_phase == 2'd1) &&
      (step_i.kind == StepKindKeyWrite) && step_i.bank;
  assign key_unmasked = (step_i.kind == StepKindKeyWrite) && (step_i.flag == StepFlagUnmasked);
  assign key_value_word = (key_mask_arrives_q && key_unmasked) ? (key_lane ^ key_mask_q) :
      key_word_q;
  assign key_mask_word = (key_mask_arrives_q && !key_unmasked) ? key_lane : key_mask_q;
  assign key_answer = (ctrl_i.state == StKey) && key_read && (ctrl_i.key_phase == 2'd3) &&
      key_rsp_valid_i;

  assign key_req_valid_o = (ctrl_i.state == StKey) && (ctrl_i.key_phase == 2'd2);
  assign key_take = key_req_valid_o && key_req_ready_i;
  assign key_last_word = (step_i.kind == StepKindKeyCommit) ||
      (ctrl_i.count == count_t'(ctrl_i.words_n) - 1'b1);
  assign key_settled = (ctrl_i.state == StKey) && (ctrl_i.key_phase == 2'd3) && !key_read &&
      (ctrl_i.count == count_t'(3));

  always_comb begin
    key_req_o = '0;
    unique case (step_i.kind)
      StepKindKeyCommit: key_req_o.op = KeyCommit;
      StepKindKeyRead: key_req_o.op = KeyRead;
      default: key_req_o.op = KeyWrite;
    endcase
    key_req_o.slot = ctrl_i.slot;
    key_req_o.word = word_count_t'(ctrl_i.count);
    key_req_o.context_id = ctrl_i.context_id;
    key_req_o.curve = ctrl_i.curve;
    key_req_o.usage = key_read ?
    '{ecdh: ctrl_i.op == OpEcdh, sign: ctrl_i.op == OpEcdsaSign}
    : ctrl_i.usage;
    key_req_o.generation = ctrl_i.key_generation;
    key_req_o.data = (step_i.kind == StepKindKeyWrite) ? key_value_word ^ key_mask_word : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_word_q <= '0;
      key_mask_q <= '0;
      key_mask_arrives_q <= 1'b0;
    end else begin
      key_mask_arrives_q <= key_mask_read;
      if (ctrl_i.state == StKey && ctrl_i.key_phase == 2'd1) begin
        key_word_q <= ((key_read && !step_i.bank) || key_unmasked) ? '0 : key_lane;
        key_mask_q <= key_unmasked ? key_lane : '0;
      end else if (ctrl_i.state != StKey) begin
        key_word_q <= '0;
        key_mask_q <= '0;
      end else if (key_mask_arrives_q && key_unmasked) begin
        key_word_q <= key_value_word;
      end else if (key_mask_arrives_q) begin
        key_mask_q <= key_lane;
      end
    end
  end

  // Staging and register file accesses
  always_comb begin
    core_ram_valid_o = 1'b0;
    core_ram_addr_o = '0;
    host_rd_valid_o = 1'b0;
    host_rd_o = '0;
    host_wr_valid_o = 1'b0;
    host_wr_o = '0;
    core_ram_write_o = 1'b0;
    core_ram_wdata_o = '0;

    unique case (ctrl_i.state)
      StHeader: begin
        core_ram_valid_o = (ctrl_i.count < count_t'(3));
        unique case (ctrl_i.count)
          count_t'(0): core_ram_addr_o = StageJobAddr;
          count_t'(1): core_ram_addr_o = StageSizeAddr;
          default: core_ram_addr_o = StageCurveAddr;
        endcase
      end
      StSetup: begin
        core_ram_valid_o = setup_ram_valid_i;
        core_ram_addr_o  = setup_ram_addr_i;
        host_wr_valid_o  = setup_wr_valid_i;
        host_wr_o        = setup_wr_i;
      end
      StRandom: begin
        core_ram_valid_o = random_ram_valid_i;
        core_ram_addr_o  = random_ram_addr_i;
        host_wr_valid_o  = random_wr_valid_i;
        host_wr_o        = random_wr_i;
      end
      StSecret: begin
        host_rd_valid_o = !secret_last;
        host_rd_o.addr  = ctrl_i.count[0] ? step_i.src : step_i.dst;
        host_rd_o.chunk = chunk_index_t'(ctrl_i.count >> 1);
        if (!ctrl_i.count[0] && !secret_mask_read) begin
          host_rd_valid_o = 1'b0;
        end
      end
      StStore: begin
        host_rd_valid_o  = !store_last;
        host_rd_o.addr   = step_i.src;
        host_rd_o.chunk  = chunk_index_t'(ctrl_i.count >> 2);
        core_ram_valid_o = (ctrl_i.count != '0);
        core_ram_write_o = 1'b1;
        core_ram_addr_o  = address_operand + stage_addr_t'(store_word);
        core_ram_wdata_o = host_rd_data_i[store_word[1:0]*WordBits+:WordBits];
      end
      StKey: begin
        host_rd_valid_o = (ctrl_i.key_phase == 2'd0) || key_mask_read;
        host_rd_o.addr = (key_mask_read != key_unmasked) ? step_i.dst : step_i.src;
        host_rd_o.chunk = chunk_index_t'(ctrl_i.count >> 2);
        host_wr_valid_o = key_answer;
        host_wr_o.addr = step_i.dst;
        host_wr_o.chunk = chunk_index_t'(ctrl_i.count >> 2);
        host_wr_o.word_enable = ChunkWords'(1) << ctrl_i.count[1:0];
        host_wr_o.data = {ChunkWords{key_rsp_i.data ^ key_word_q}};
      end
      StCopy: begin
        core_ram_valid_o = copy_ram_valid_i;
        core_ram_addr_o  = copy_ram_addr_i;
        host_rd_valid_o  = copy_mask_read_i;
        host_rd_o.addr   = step_i.src;
        host_rd_o.chunk  = copy_mask_chunk_i;
        host_wr_valid_o  = copy_wr_valid_i;
        host_wr_o        = copy_wr_i;
      end
      StStream: begin
        host_rd_valid_o = stream_read_i;
        host_rd_o.addr  = step_i.src;
        host_rd_o.chunk = chunk_index_t'(ctrl_i.count);
        if (step_i.kind == StepKindMove) begin
          host_wr_valid_o = stream_data_i;
          host_wr_o.addr = step_i.dst;
          host_wr_o.chunk = stream_chunk_i;
          host_wr_o.word_enable = '1;
          host_wr_o.data = host_rd_data_i;
        end else if (step_i.kind == StepKindOne) begin
          host_wr_valid_o = (ctrl_i.count < count_t'(step_chunks));
          host_wr_o.addr = step_i.dst;
          host_wr_o.chunk = chunk_index_t'(ctrl_i.count);
          host_wr_o.word_enable = '1;
          host_wr_o.data = chunk_t'(ctrl_i.count == '0);
        end
      end
      default: begin
        core_ram_valid_o = 1'b0;
      end
    endcase
  end

  // Bit length of h, from word 0 of the chunk that a cofactor load streams
  logic [6:0] cofactor_bits;

  always_comb begin
    cofactor_bits = '0;
    for (int i = 0; i < WordBits; i++) begin
      if (host_rd_data_i[i]) cofactor_bits = 7'(i + 1);
    end
  end

  // Control and step fields that only the controller reads
  logic unused_fields;
  assign unused_fields = ^{ctrl_i, step_i, key_rsp_i};

  assign address_p_o = address_p;
  assign address_n_o = address_n;
  assign step_chunks_o = step_chunks;
  assign copy_cmd_o = copy_cmd;
  assign cofactor_bits_o = cofactor_bits;
  assign secret_last_o = secret_last;
  assign scalar_load_o = scalar_load;
  assign scalar_chunk_o = scalar_chunk;
  assign mask_o = mask_q;
  assign store_last_o = store_last;
  assign key_take_o = key_take;
  assign key_read_o = key_read;
  assign key_answer_o = key_answer;
  assign key_last_word_o = key_last_word;
  assign key_settled_o = key_settled;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_ram_valid_o && core_ram_write_o
                   |-> ctrl_i.state == StStore)
  else $error("staging write outside a result store");
  assert property (@(posedge clk_i) disable iff (!rst_ni) host_wr_valid_o |-> ctrl_i.state inside
                   {StSetup, StRandom, StKey, StCopy, StStream})
  else $error("register file write outside a writing step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) key_req_valid_o |-> ctrl_i.state == StKey)
  else $error("key slot request outside a key step");
`endif

endmodule
