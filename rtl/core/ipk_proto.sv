// Job controller of one core.
// We take a dispatched job from its staging bank, set up the curve in the multiplier, the ALU
// and the check unit, and run the operation as a fixed list of steps from ipk_proto_steps:
// operand copies with range checks, register moves and ipk_seq routine calls. The list depends
// only on the operation, and loop bounds only on the curve. At the end of every job, whatever
// its status, we stop the sequencer, zeroize the register file, the scalar register and the
// units, and then report done.
module ipk_proto
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type stage_wr_t = ipk_pkg::stage_wr_t,
    parameter type stage_rd_req_t = ipk_pkg::stage_rd_req_t,
    parameter type stage_rd_data_t = ipk_pkg::stage_rd_data_t,
    parameter type dispatch_t = ipk_pkg::dispatch_cmd_t,
    parameter type kill_t = ipk_pkg::dispatch_kill_t,
    parameter type done_t = ipk_pkg::core_done_t,
    parameter type cfg_t = ipk_pkg::cfg_wr_t,
    parameter type call_t = ipk_pkg::seq_call_t,
    parameter type scalar_req_t = ipk_pkg::scalar_req_t,
    parameter type scalar_rsp_t = ipk_pkg::scalar_rsp_t,
    parameter type rf_rd_req_t = ipk_pkg::rf_rd_req_t,
    parameter type rf_wr_t = ipk_pkg::rf_wr_t,
    parameter type check_t = ipk_pkg::check_req_t,
    parameter type key_req_t = ipk_pkg::key_req_t,
    parameter type key_rsp_t = ipk_pkg::key_rsp_t,
    parameter type rng_rsp_t = ipk_pkg::rng_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler
    input  logic                 stage_wr_valid_i,
    output logic                 stage_wr_ready_o,
    input  stage_wr_t            stage_wr_i,
    input  logic                 stage_rd_valid_i,
    output logic                 stage_rd_ready_o,
    input  stage_rd_req_t        stage_rd_i,
    output logic                 stage_rd_data_valid_o,
    output stage_rd_data_t       stage_rd_data_o,
    output logic           [1:0] bank_free_o,
    input  logic                 dispatch_valid_i,
    output logic                 dispatch_ready_o,
    input  dispatch_t            dispatch_i,
    input  logic                 kill_valid_i,
    output logic                 kill_ready_o,
    input  kill_t                kill_i,
    output logic                 done_valid_o,
    input  logic                 done_ready_i,
    output done_t                done_o,
    input  logic                 release_valid_i,
    output logic                 release_ready_o,
    input  logic                 release_bank_i,
    output logic                 busy_o,

    // Key slots and entropy, for the secret operations
    output logic     key_req_valid_o,
    input  logic     key_req_ready_i,
    output key_req_t key_req_o,
    input  logic     key_rsp_valid_i,
    input  key_rsp_t key_rsp_i,
    input  logic     rng_valid_i,
    output logic     rng_ready_o,
    input  rng_rsp_t rng_i,
    input  logic     entropy_fail_i,

    // Curve ROM
    output curve_id_e   rom_curve_o,
    output curve_item_e rom_item_o,
    output word_count_t rom_word_o,
    input  word_t       rom_word_i,
    input  curve_mode_t rom_mode_i,
    input  word_t       rom_header_i,
    input  logic        rom_valid_i,

    // Curve set-up bus
    output logic cfg_valid_o,
    output cfg_t cfg_o,
    input  logic mul_cfg_busy_i,
    input  logic alu_cfg_busy_i,

    // Sequencer
    output logic        call_valid_o,
    input  logic        call_ready_i,
    output call_t       call_o,
    output logic        seq_abort_o,
    input  logic        seq_busy_i,
    input  logic        seq_done_i,
    input  logic        mul_req_valid_i,
    input  logic        alu_req_valid_i,
    input  scalar_req_t scalar_req_i,
    output scalar_rsp_t scalar_rsp_o,
    output logic        host_rd_valid_o,
    output rf_rd_req_t  host_rd_o,
    input  chunk_t      host_rd_data_i,
    output logic        host_wr_valid_o,
    output rf_wr_t      host_wr_o,

    // Checks
    output logic    chk_clear_o,
    output logic    check_valid_o,
    output check_t  check_o,
    output logic    check_close_o,
    output logic    fail_valid_o,
    output status_e fail_status_o,
    output logic    parity_error_o,
    input  logic    chk_error_i,
    input  status_e chk_status_i,

    // Zeroize of the datapath
    output logic zeroize_o,
    output logic mul_zeroize_o
);

  localparam int unsigned StepBits = 5;
  localparam int unsigned CountBits = 8;
  localparam int unsigned SettleCycles = 1;
  localparam int unsigned ZeroizeCycles = 24;
  // Dummy-row seed of a public job, where the multiplier never runs in secret mode
  localparam word_t PublicSeed = 64'h9e37_79b9_7f4a_7c15;
  // Header phase counts: the curve header is in at 4, and a secret job takes its seed at 5
  localparam int unsigned HeaderLast = 4;
  localparam int unsigned HeaderSeed = 5;
  localparam int unsigned HeaderStart = 6;

  typedef logic [StepBits-1:0] step_index_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [DegreeBits-1:0] bit_length_t;

  typedef enum logic [3:0] {
    StIdle,
    StHeader,
    StSetup,
    StStep,
    StCopy,
    StStream,
    StCall,
    StCallWait,
    StSettle,
    StRandom,
    StSecret,
    StStore,
    StKey,
    StBlind,
    StFinish,
    StDone
  } state_e;

  // Control state, covered by one parity bit
  typedef struct packed {
    state_e      state;
    step_index_t step;
    count_t      count;
    logic        bank;
    logic        queued;
    logic        queued_bank;
    logic        killed;
    status_e     kill_status;
    logic        queued_killed;
    status_e     queued_kill_status;
    job_op_e     op;
    curve_id_e   curve;
    logic [15:0] digest_bits;
    word_count_t words_p;
    word_count_t words_n;
    word_count_t digest_words;
    word_t       header;
    logic        point_bad;
    logic        signature_bad;
    logic        scalar_bad;
    logic        secret;
    logic        key_in_slot;
    key_slot_t   slot;
    context_id_t context_id;
    key_usage_t  usage;
    logic [7:0]  key_generation;
    logic [1:0]  key_phase;
    logic        order_below_field;
    logic        all_zero;
    logic        a_minus_3;
    logic        fault_pending;
    logic [5:0]  quiet_wait;
    logic        reset_cleared;
    status_e     done_status;
    result_words_t result_words;
  } ctrl_t;

  ctrl_t ctrl_q, ctrl_d;
  logic ctrl_parity_q;
  step_t step;
  word_t ram_rdata;
  bit_length_t bits_p;
  bit_length_t bits_n;
  logic abort_job;

  logic steps_supported;
  logic loaded;
  field_mode_e setup_field_mode;

  assign loaded = (ctrl_q.curve == CurveLoaded);

  ipk_proto_steps #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_steps (
      .op_i         (ctrl_q.op),
      .curve_i      (ctrl_q.curve),
      .key_in_slot_i(ctrl_q.key_in_slot),
      .field_i      (setup_field_mode),
      .index_i      (ctrl_q.step),
      .step_o       (step),
      .supported_o  (steps_supported)
  );

  // Curve and operand geometry
  stage_addr_t address_p;
  stage_addr_t address_n;
  stage_addr_t address_g;
  stage_addr_t address_operand;
  word_count_t chunks_p;
  word_count_t chunks_n;
  word_count_t step_chunks;
  bit_length_t digest_shift;

  assign address_p = StageCurveAddr + stage_addr_t'(1);
  // A binary table has no p, so G and n come one element earlier
  assign address_n = address_p + stage_addr_t'(ctrl_q.words_p) *
      ((setup_field_mode == FieldPrime) ? stage_addr_t'(5) : stage_addr_t'(4));
  assign address_g = address_p + stage_addr_t'(ctrl_q.words_p) *
      ((setup_field_mode == FieldPrime) ? stage_addr_t'(3) : stage_addr_t'(2));
  assign chunks_p = (ctrl_q.words_p + word_count_t'(3)) >> 2;
  assign chunks_n = (ctrl_q.words_n + word_count_t'(3)) >> 2;
  assign step_chunks = (step.kind == StepKindCofactor) ? word_count_t'(1) :
      step.order ? chunks_n : chunks_p;
  assign digest_shift = (ctrl_q.digest_bits > 16'(bits_n)) ?
      bit_length_t'(ctrl_q.digest_bits - 16'(bits_n)) : '0;

  always_comb begin
    unique case (step.operand)
      StepOperandR: address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words);
      StepOperandS:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words) +
          stage_addr_t'(ctrl_q.words_n);
      StepOperandQx:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words) +
          stage_addr_t'(ctrl_q.words_n) * stage_addr_t'(2);
      StepOperandQy:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words) +
          stage_addr_t'(ctrl_q.words_n) * stage_addr_t'(2) + stage_addr_t'(ctrl_q.words_p);
      StepOperandN: address_operand = address_n;
      StepOperandPointY: address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.words_p);
      StepOperandScalarAfterPoint:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.words_p) * stage_addr_t'(2);
      StepOperandResultX: address_operand = StageResultAddr;
      StepOperandResultY: address_operand = StageResultAddr + stage_addr_t'(ctrl_q.words_p);
      StepOperandCofactor: address_operand = address_n + stage_addr_t'(ctrl_q.words_n);
      StepOperandResultS: address_operand = StageResultAddr + stage_addr_t'(ctrl_q.words_n);
      StepOperandGx: address_operand = address_g;
      StepOperandGy: address_operand = address_g + stage_addr_t'(ctrl_q.words_p);
      default: address_operand = StageOperandAddr;
    endcase
  end

  // Operand copy engine
  copy_cmd_t copy_cmd;
  logic copy_start;
  logic copy_busy;
  logic copy_parity_error;
  logic stage_parity_error;
  logic copy_done;
  logic copy_less;
  logic copy_nonzero;
  logic copy_ram_valid;
  stage_addr_t copy_ram_addr;
  logic copy_wr_valid;
  rf_wr_t copy_wr;

  always_comb begin
    copy_cmd = '0;
    copy_cmd.src = address_operand;
    copy_cmd.dst = step.dst;
    copy_cmd.top_bits = 7'd64;
    copy_cmd.compare = 1'b1;
    unique case (step.operand)
      StepOperandDigest: begin
        copy_cmd.words = ctrl_q.words_n;
        copy_cmd.in_words = ctrl_q.digest_words;
        copy_cmd.top_bits = (ctrl_q.digest_bits[5:0] == '0) ? 7'd64 :
            {1'b0, ctrl_q.digest_bits[5:0]};
        copy_cmd.word_shift = word_count_t'(digest_shift >> 6);
        copy_cmd.bit_shift = digest_shift[5:0];
        copy_cmd.compare = 1'b0;
      end
      StepOperandR, StepOperandS, StepOperandScalarFirst, StepOperandScalarAfterPoint: begin
        copy_cmd.words = ctrl_q.words_n;
        copy_cmd.in_words = ctrl_q.words_n;
        copy_cmd.modulus = address_n;
      end
      StepOperandCofactor: begin
        copy_cmd.words = word_count_t'(1);
        copy_cmd.in_words = word_count_t'(1);
        copy_cmd.compare = 1'b0;
      end
      StepOperandN: begin
        copy_cmd.words = ctrl_q.words_n;
        copy_cmd.in_words = ctrl_q.words_n;
        copy_cmd.modulus = address_p;
      end
      // A binary coordinate must have degree below m
      default: begin
        copy_cmd.words = ctrl_q.words_p;
        copy_cmd.in_words = ctrl_q.words_p;
        copy_cmd.modulus = address_p;
        copy_cmd.power = (setup_field_mode != FieldPrime);
        copy_cmd.degree = bits_p;
      end
    endcase
  end

  ipk_proto_copy #(
      .cmd_t  (copy_cmd_t),
      .rf_wr_t(rf_wr_t)
  ) u_copy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (ctrl_q.state == StFinish),
      .start_i       (copy_start),
      .cmd_i         (copy_cmd),
      .busy_o        (copy_busy),
      .parity_error_o(copy_parity_error),
      .done_o        (copy_done),
      .less_o        (copy_less),
      .nonzero_o     (copy_nonzero),
      .ram_valid_o   (copy_ram_valid),
      .ram_addr_o    (copy_ram_addr),
      .ram_rdata_i   (ram_rdata),
      .rf_wr_valid_o (copy_wr_valid),
      .rf_wr_o       (copy_wr)
  );

  // Staging RAM
  logic core_ram_valid;
  logic core_ram_write;
  stage_addr_t core_ram_addr;
  word_t core_ram_wdata;
  logic dispatch_take;
  logic release_take;
  logic kill_take;

  assign dispatch_take = dispatch_valid_i && dispatch_ready_o;
  assign release_take = release_valid_i && release_ready_o;
  assign kill_take = kill_valid_i && kill_ready_o;

  ipk_proto_stage #(
      .Cfg            (Cfg),
      .stage_wr_t     (stage_wr_t),
      .stage_rd_req_t (stage_rd_req_t),
      .stage_rd_data_t(stage_rd_data_t)
  ) u_stage (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .stage_wr_valid_i     (stage_wr_valid_i),
      .stage_wr_ready_o     (stage_wr_ready_o),
      .stage_wr_i           (stage_wr_i),
      .stage_rd_valid_i     (stage_rd_valid_i),
      .stage_rd_ready_o     (stage_rd_ready_o),
      .stage_rd_i           (stage_rd_i),
      .stage_rd_data_valid_o(stage_rd_data_valid_o),
      .stage_rd_data_o      (stage_rd_data_o),
      .bank_free_o          (bank_free_o),
      .dispatch_i           (dispatch_take),
      .dispatch_bank_i      (dispatch_i.bank),
      .release_i            (release_take),
      .release_bank_i       (release_bank_i),
      .core_valid_i         (core_ram_valid),
      .core_write_i         (core_ram_write),
      .core_bank_i          (ctrl_q.bank),
      .core_addr_i          (core_ram_addr),
      .core_wdata_i         (core_ram_wdata),
      .core_rdata_o         (ram_rdata),
      .parity_error_o       (stage_parity_error)
  );

  // Scalar register
  logic scalar_load;
  logic scalar_clear;
  logic scalar_chunk_load;
  chunk_t mask_q;
  logic [ScalarChunkBits-1:0] scalar_chunk;

  // Blinding of the scalar register: h is loaded, the preparation draws t and the mask, and
  // the secret load that follows leaves k + t h n in shares
  logic scalar_rand_ready;
  logic scalar_blind_busy;
  logic scalar_blind_start;
  loop_count_t scalar_slots;
  logic scalar_parity_error;

  assign scalar_blind_start = (ctrl_q.state == StBlind) && (ctrl_q.count == '0);

  ipk_proto_scalar #(
      .cfg_t       (cfg_t),
      .rng_rsp_t   (rng_rsp_t),
      .scalar_req_t(scalar_req_t),
      .scalar_rsp_t(scalar_rsp_t)
  ) u_scalar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (scalar_clear),
      .cfg_valid_i    (cfg_valid_o),
      .cfg_i          (cfg_o),
      .load_valid_i   (scalar_load),
      .load_public_i  (step.kind != StepKindSecret),
      .load_bank_i    (step.bank),
      .load_cofactor_i(step.kind == StepKindCofactor),
      .load_chunk_i   (scalar_chunk),
      .load_data_i    (host_rd_data_i),
      .load_mask_i    (mask_q),
      .blind_start_i  (scalar_blind_start),
      .rand_valid_i   (rng_valid_i),
      .rand_ready_o   (scalar_rand_ready),
      .rand_i         (rng_i),
      .blind_busy_o   (scalar_blind_busy),
      .slots_o        (scalar_slots),
      .parity_error_o (scalar_parity_error),
      .scalar_req_i   (scalar_req_i),
      .scalar_rsp_o   (scalar_rsp_o)
  );

  // Job word, size word and curve header
  stage_job_word_t job_word;
  stage_size_word_t size_word;
  logic supported;
  logic header_ok;
  logic header_fail;
  status_e header_fail_status;

  assign job_word  = stage_job_word_t'(ram_rdata);
  assign size_word = stage_size_word_t'(ram_rdata);

  logic unused_header;
  assign unused_header = ^{job_word.spare_hi, job_word.spare_lo, job_word.flags[7:3],
                           size_word.spare};

  // A ROM curve's staged table must carry the ROM's own header and word counts
  assign supported = steps_supported && (rom_valid_i || loaded);
  assign header_ok = loaded || ((ctrl_q.header == rom_header_i) &&
      (rom_mode_i.words_p == ctrl_q.words_p) && (rom_mode_i.words_n == ctrl_q.words_n));
  assign header_fail = (ctrl_q.state == StHeader) && (ctrl_q.count == count_t'(HeaderLast)) &&
      (ctrl_q.op != OpNop) && (!supported || !header_ok);
  assign header_fail_status = !supported ? StatusBadDescriptor : StatusCurveInvalid;

  // Curve set-up
  logic setup_start;
  logic setup_done;
  logic setup_mismatch;
  logic setup_invalid;
  logic setup_a_minus_3;
  logic [2:0] setup_compare_bound;
  logic setup_parity_error;
  logic setup_ram_valid;
  stage_addr_t setup_ram_addr;
  logic setup_wr_valid;
  rf_wr_t setup_wr;

  assign setup_start = (ctrl_q.state == StHeader) && !abort_job &&
      (((ctrl_q.count == count_t'(HeaderLast)) && !ctrl_q.secret && (ctrl_q.op != OpNop) &&
        supported && header_ok) || (ctrl_q.count == count_t'(HeaderStart)));

  // Dummy-row seed, one random word for a secret job
  word_t seed_q;
  logic seed_ready;
  logic seed_take;

  assign seed_ready = (ctrl_q.state == StHeader) && (ctrl_q.count == count_t'(HeaderSeed));
  assign seed_take = seed_ready && rng_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_q <= PublicSeed;
    end else if (seed_take) begin
      seed_q <= rng_i.data;
    end else if (ctrl_q.state == StFinish) begin
      seed_q <= PublicSeed;
    end
  end
  assign rom_curve_o = ctrl_q.curve;

  ipk_proto_setup #(
      .cfg_t     (cfg_t),
      .rf_wr_t   (rf_wr_t),
      .PublicSeed(PublicSeed)
  ) u_setup (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (setup_start),
      .abort_i       (ctrl_q.state == StFinish),
      .words_p_i     (ctrl_q.words_p),
      .words_n_i     (ctrl_q.words_n),
      .mode_i        (rom_mode_i),
      .loaded_i      (loaded),
      .header_i      (ctrl_q.header),
      .seed_i        (seed_q),
      .done_o        (setup_done),
      .mismatch_o    (setup_mismatch),
      .invalid_o     (setup_invalid),
      .field_mode_o  (setup_field_mode),
      .a_minus_3_o   (setup_a_minus_3),
      .compare_bound_o(setup_compare_bound),
      .bits_p_o      (bits_p),
      .bits_n_o      (bits_n),
      .parity_error_o(setup_parity_error),
      .ram_valid_o   (setup_ram_valid),
      .ram_addr_o    (setup_ram_addr),
      .ram_rdata_i   (ram_rdata),
      .rom_item_o    (rom_item_o),
      .rom_word_o    (rom_word_o),
      .rom_word_i    (rom_word_i),
      .rf_wr_valid_o (setup_wr_valid),
      .rf_wr_o       (setup_wr),
      .cfg_valid_o   (cfg_valid_o),
      .cfg_o         (cfg_o),
      .mul_cfg_busy_i(mul_cfg_busy_i),
      .alu_cfg_busy_i(alu_cfg_busy_i)
  );

  // Register file stream steps: move, scalar load, zero test, constant one
  logic stream_reads;
  logic stream_read;
  logic stream_data;
  logic stream_last;
  chunk_index_t stream_chunk;
  logic chunk_zero;

  assign stream_reads = step.kind inside {StepKindMove, StepKindScalar, StepKindZero,
                                          StepKindCofactor};
  assign stream_read = (ctrl_q.state == StStream) && stream_reads &&
      (ctrl_q.count < count_t'(step_chunks));
  assign stream_data = (ctrl_q.state == StStream) && stream_reads && (ctrl_q.count != '0);
  assign stream_last = (ctrl_q.state == StStream) && (ctrl_q.count == count_t'(step_chunks));
  assign stream_chunk = chunk_index_t'(ctrl_q.count - 1'b1);
  assign chunk_zero = (host_rd_data_i == '0);

  // Secret scalar load: mask chunk j, then scalar chunk j, loaded as two shares
  logic secret_last;
  logic secret_mask_read;

  assign secret_mask_read = !ctrl_q.count[0] && (ctrl_q.count < count_t'({chunks_n, 1'b0}));
  assign secret_last = (ctrl_q.state == StSecret) && (ctrl_q.count == count_t'({chunks_n, 1'b0}));
  assign scalar_chunk_load = (ctrl_q.state == StSecret) && !ctrl_q.count[0] &&
      (ctrl_q.count != '0);
  assign scalar_load = (stream_data && (step.kind inside {StepKindScalar, StepKindCofactor})) ||
      scalar_chunk_load;
  assign scalar_chunk = (ctrl_q.state == StSecret) ?
      ScalarChunkBits'((ctrl_q.count >> 1) - 1'b1) : ScalarChunkBits'(ctrl_q.count - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (ctrl_q.state == StSecret && ctrl_q.count[0]) begin
      mask_q <= host_rd_data_i;
    end else if (ctrl_q.state != StSecret) begin
      mask_q <= '0;
    end
  end

  // Result stores, one word a cycle from the register file into the result area
  word_count_t store_words;
  logic store_last;
  word_count_t store_word;

  assign store_words = step.order ? ctrl_q.words_n : ctrl_q.words_p;
  assign store_last = (ctrl_q.state == StStore) && (ctrl_q.count == count_t'(store_words));
  assign store_word = word_count_t'(ctrl_q.count - 1'b1);

  // Key slot reads and writes, one word at a time, and the commit
  word_t key_word_q;
  logic key_take;
  logic key_last_word;
  logic key_settled;
  logic key_read;
  logic key_answer;

  assign key_read = (step.kind == StepKindKeyRead);
  assign key_answer = (ctrl_q.state == StKey) && key_read && (ctrl_q.key_phase == 2'd3) &&
      key_rsp_valid_i;

  assign key_req_valid_o = (ctrl_q.state == StKey) && (ctrl_q.key_phase == 2'd2);
  assign key_take = key_req_valid_o && key_req_ready_i;
  assign key_last_word = (step.kind == StepKindKeyCommit) ||
      (ctrl_q.count == count_t'(ctrl_q.words_n) - 1'b1);
  assign key_settled = (ctrl_q.state == StKey) && (ctrl_q.key_phase == 2'd3) && !key_read &&
      (ctrl_q.count == count_t'(3));

  always_comb begin
    key_req_o = '0;
    unique case (step.kind)
      StepKindKeyCommit: key_req_o.op = KeyCommit;
      StepKindKeyRead: key_req_o.op = KeyRead;
      default: key_req_o.op = KeyWrite;
    endcase
    key_req_o.slot = ctrl_q.slot;
    key_req_o.word = word_count_t'(ctrl_q.count);
    key_req_o.context_id = ctrl_q.context_id;
    key_req_o.curve = ctrl_q.curve;
    key_req_o.usage = key_read ? '{ecdh: ctrl_q.op == OpEcdh, sign: ctrl_q.op == OpEcdsaSign} :
        ctrl_q.usage;
    key_req_o.generation = ctrl_q.key_generation;
    key_req_o.data = (step.kind == StepKindKeyWrite) ? key_word_q : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      key_word_q <= '0;
    end else if (ctrl_q.state == StKey && ctrl_q.key_phase == 2'd1) begin
      key_word_q <= host_rd_data_i[ctrl_q.count[1:0]*WordBits+:WordBits];
    end else if (ctrl_q.state != StKey) begin
      key_word_q <= '0;
    end
  end

  // Random fills and scalar draws
  logic random_start;
  logic random_rng_ready;
  logic random_busy;

  assign rng_ready_o = random_rng_ready || seed_ready || scalar_rand_ready;
  logic random_done;
  logic random_parity_error;
  logic random_ram_valid;
  stage_addr_t random_ram_addr;
  logic random_wr_valid;
  rf_wr_t random_wr;

  assign random_start = (ctrl_q.state == StStep) && (step.kind == StepKindRandom) &&
      !seq_busy_i && !abort_job;

  ipk_proto_random #(
      .rf_wr_t  (rf_wr_t),
      .rng_rsp_t(rng_rsp_t)
  ) u_random (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (ctrl_q.state == StFinish),
      .start_i       (random_start),
      .words_i       (step.order ? ctrl_q.words_n : ctrl_q.words_p),
      .sample_i      (step.flag inside {StepFlagScalar, StepFlagLambda}),
      .below_i       ((step.flag == StepFlagScalar) || (setup_field_mode == FieldPrime)),
      .bits_i        (step.order ? bits_n : bits_p),
      .modulus_i     (step.order ? address_n : address_p),
      .dst_i         (step.dst),
      .busy_o        (random_busy),
      .done_o        (random_done),
      .parity_error_o(random_parity_error),
      .rng_valid_i   (rng_valid_i),
      .rng_ready_o   (random_rng_ready),
      .rng_i         (rng_i),
      .ram_valid_o   (random_ram_valid),
      .ram_addr_o    (random_ram_addr),
      .ram_rdata_i   (ram_rdata),
      .rf_wr_valid_o (random_wr_valid),
      .rf_wr_o       (random_wr)
  );

  // Staging and register file accesses
  always_comb begin
    core_ram_valid = 1'b0;
    core_ram_addr = '0;
    host_rd_valid_o = 1'b0;
    host_rd_o = '0;
    host_wr_valid_o = 1'b0;
    host_wr_o = '0;
    core_ram_write = 1'b0;
    core_ram_wdata = '0;

    unique case (ctrl_q.state)
      StHeader: begin
        core_ram_valid = (ctrl_q.count < count_t'(3));
        unique case (ctrl_q.count)
          count_t'(0): core_ram_addr = StageJobAddr;
          count_t'(1): core_ram_addr = StageSizeAddr;
          default: core_ram_addr = StageCurveAddr;
        endcase
      end
      StSetup: begin
        core_ram_valid  = setup_ram_valid;
        core_ram_addr   = setup_ram_addr;
        host_wr_valid_o = setup_wr_valid;
        host_wr_o       = setup_wr;
      end
      StRandom: begin
        core_ram_valid  = random_ram_valid;
        core_ram_addr   = random_ram_addr;
        host_wr_valid_o = random_wr_valid;
        host_wr_o       = random_wr;
      end
      StSecret: begin
        host_rd_valid_o = !secret_last;
        host_rd_o.addr  = ctrl_q.count[0] ? step.src : step.dst;
        host_rd_o.chunk = chunk_index_t'(ctrl_q.count >> 1);
        if (!ctrl_q.count[0] && !secret_mask_read) begin
          host_rd_valid_o = 1'b0;
        end
      end
      StStore: begin
        host_rd_valid_o = !store_last;
        host_rd_o.addr  = step.src;
        host_rd_o.chunk = chunk_index_t'(ctrl_q.count >> 2);
        core_ram_valid  = (ctrl_q.count != '0);
        core_ram_write  = 1'b1;
        core_ram_addr   = address_operand + stage_addr_t'(store_word);
        core_ram_wdata  = host_rd_data_i[store_word[1:0]*WordBits+:WordBits];
      end
      StKey: begin
        host_rd_valid_o = (ctrl_q.key_phase == 2'd0);
        host_rd_o.addr  = step.src;
        host_rd_o.chunk = chunk_index_t'(ctrl_q.count >> 2);
        host_wr_valid_o = key_answer;
        host_wr_o.addr = step.dst;
        host_wr_o.chunk = chunk_index_t'(ctrl_q.count >> 2);
        host_wr_o.word_enable = ChunkWords'(1) << ctrl_q.count[1:0];
        host_wr_o.data = {ChunkWords{key_rsp_i.data}};
      end
      StCopy: begin
        core_ram_valid  = copy_ram_valid;
        core_ram_addr   = copy_ram_addr;
        host_wr_valid_o = copy_wr_valid;
        host_wr_o       = copy_wr;
      end
      StStream: begin
        host_rd_valid_o = stream_read;
        host_rd_o.addr  = step.src;
        host_rd_o.chunk = chunk_index_t'(ctrl_q.count);
        if (step.kind == StepKindMove) begin
          host_wr_valid_o = stream_data;
          host_wr_o.addr = step.dst;
          host_wr_o.chunk = stream_chunk;
          host_wr_o.word_enable = '1;
          host_wr_o.data = host_rd_data_i;
        end else if (step.kind == StepKindOne) begin
          host_wr_valid_o = (ctrl_q.count < count_t'(step_chunks));
          host_wr_o.addr = step.dst;
          host_wr_o.chunk = chunk_index_t'(ctrl_q.count);
          host_wr_o.word_enable = '1;
          host_wr_o.data = chunk_t'(ctrl_q.count == '0);
        end
      end
      default: begin
        core_ram_valid = 1'b0;
      end
    endcase
  end

  // Routine calls
  loop_count_t call_bound;

  always_comb begin
    unique case (step.bound)
      StepBoundWindowsP: call_bound = loop_count_t'((bits_p + bit_length_t'(3)) >> 2);
      StepBoundWindowsN: call_bound = loop_count_t'((bits_n + bit_length_t'(3)) >> 2);
      StepBoundBitsN: call_bound = loop_count_t'(bits_n);
      StepBoundCompare: begin
        call_bound = loaded ? loop_count_t'(setup_compare_bound) :
            loop_count_t'(ctrl_q.order_below_field);
      end
      StepBoundSlots: call_bound = scalar_slots;
      default: call_bound = '0;
    endcase
  end

  // Call flag 0 selects the point formulas for a = p - 3, which both ROM prime curves have.
  // The compare bound is the largest j with j n below p, which is 1 or 0 for cofactor 1. Set-up
  // counts it for a loaded curve.
  assign call_valid_o = (ctrl_q.state == StCall);
  assign call_o.routine = step.routine;
  assign call_o.secret = ctrl_q.secret;
  assign call_o.bound = call_bound;
  assign call_o.flags = CallFlagBits'(ctrl_q.a_minus_3);
  assign check_valid_o = call_valid_o && call_ready_i && step.checked;
  assign check_o = step.check;
  assign check_close_o = (ctrl_q.state == StSettle) && step.checked &&
      (ctrl_q.count == count_t'(SettleCycles - 1));

  // Failures raised by the controller
  logic flag_failed;
  logic step_fail;

  always_comb begin
    unique case (step.flag)
      StepFlagPoint: flag_failed = ctrl_q.point_bad;
      StepFlagSignature: flag_failed = ctrl_q.signature_bad;
      StepFlagScalar: flag_failed = ctrl_q.scalar_bad;
      default: flag_failed = 1'b0;
    endcase
  end

  always_comb begin
    step_fail = 1'b0;
    if (ctrl_q.state == StStep && !seq_busy_i && step.kind == StepKindFail) begin
      step_fail = flag_failed;
    end else if (stream_last && step.kind == StepKindZero && step.flag != StepFlagRedraw) begin
      step_fail = ctrl_q.all_zero && chunk_zero;
    end
  end

  // A parity error while no job runs is reported by the next job, because the check unit
  // is cleared at job start
  logic pending_report;

  assign pending_report = (ctrl_q.state == StHeader) && (ctrl_q.count == count_t'(1)) &&
      ctrl_q.fault_pending;
  // A staged ROM table whose p or n differs from the ROM is a staging fault, and a loaded
  // table outside the acceptance rules is CURVE_INVALID
  logic table_fail;

  assign table_fail   = (ctrl_q.state == StSetup) && setup_done &&
      (setup_mismatch || setup_invalid);

  // Entropy failure at any time of a secret job, and a refused key slot access
  logic job_running;
  logic entropy_fail;
  logic key_fail;

  assign job_running = !(ctrl_q.state inside {StIdle, StFinish, StDone});
  assign entropy_fail = job_running && ctrl_q.secret && entropy_fail_i;
  assign key_fail = job_running && key_rsp_valid_i && (key_rsp_i.denied || key_rsp_i.stale);
  assign fail_valid_o = step_fail || header_fail || pending_report || table_fail ||
      entropy_fail || key_fail;

  always_comb begin
    if (pending_report || (table_fail && setup_mismatch)) begin
      fail_status_o = StatusFault;
    end else if (table_fail) begin
      fail_status_o = StatusCurveInvalid;
    end else if (entropy_fail) begin
      fail_status_o = StatusEntropyFail;
    end else if (key_fail) begin
      fail_status_o = StatusKeyPolicy;
    end else if (header_fail) begin
      fail_status_o = header_fail_status;
    end else begin
      fail_status_o = step.status;
    end
  end

  // The sequencer is stopped and the units are cleared on one edge, in a cycle with no unit
  // request pending. A zeroize drops the units' ready, so in any other cycle the abort would
  // withdraw a held request, and a result in flight would reach a register no longer busy.
  // Every routine leaves such a cycle within a few products, and after 63 cycles we stop
  // anyway, so that a stuck unit cannot hold the core.
  logic units_quiet;
  logic finish_edge;
  logic post_reset;

  assign post_reset = (ctrl_q.state == StIdle) && !ctrl_q.reset_cleared;

  assign units_quiet = !mul_req_valid_i && !alu_req_valid_i;
  assign finish_edge = (ctrl_q.state == StFinish) && (ctrl_q.count == '0) &&
      (units_quiet || ctrl_q.quiet_wait == '1);
  assign abort_job = (chk_error_i || ctrl_q.killed) &&
      !(ctrl_q.state inside {StIdle, StFinish, StDone});
  assign copy_start = (ctrl_q.state == StStep) && (step.kind == StepKindCopy) && !seq_busy_i &&
      !abort_job;

  // Status of a finished job, and its result length
  status_e final_status;
  result_words_t result_words;

  always_comb begin
    unique case (ctrl_q.op)
      OpPointMul, OpKeyLoad, OpKeyGen: result_words = result_words_t'({ctrl_q.words_p, 1'b0});
      OpEcdh: result_words = result_words_t'(ctrl_q.words_p);
      OpEcdsaSign: result_words = result_words_t'({ctrl_q.words_n, 1'b0});
      default: result_words = '0;
    endcase
  end

  always_comb begin
    if (ctrl_q.killed) begin
      final_status = ctrl_q.kill_status;
    end else if (chk_error_i) begin
      final_status = chk_status_i;
    end else begin
      final_status = StatusOk;
    end
  end

  // Parity of the controller, the set-up sequencer, the copy engine and the bank states
  logic parity_any;

  assign parity_any = (^ctrl_q != ctrl_parity_q) || setup_parity_error || copy_parity_error ||
      stage_parity_error || random_parity_error || scalar_parity_error;

  // Controller
  always_comb begin
    ctrl_d = ctrl_q;

    if (parity_any && (ctrl_q.state inside {StIdle, StDone})) begin
      ctrl_d.fault_pending = 1'b1;
    end else if (pending_report) begin
      ctrl_d.fault_pending = 1'b0;
    end

    // Queue and kill bookkeeping
    if (dispatch_take) begin
      ctrl_d.queued = 1'b1;
      ctrl_d.queued_bank = dispatch_i.bank;
      ctrl_d.queued_killed = 1'b0;
    end
    if (kill_take) begin
      if (!(ctrl_q.state inside {StIdle, StDone}) && kill_i.bank == ctrl_q.bank) begin
        ctrl_d.killed = 1'b1;
        ctrl_d.kill_status = kill_i.status;
      end else if (ctrl_q.queued && kill_i.bank == ctrl_q.queued_bank) begin
        ctrl_d.queued_killed = 1'b1;
        ctrl_d.queued_kill_status = kill_i.status;
      end
    end

    if (abort_job) begin
      ctrl_d.state = StFinish;
      ctrl_d.count = '0;
    end else begin
      unique case (ctrl_q.state)
        // After reset the datapath is cleared once before the first job, because the register
        // file and the unit pipelines hold data flops without reset
        StIdle: begin
          if (!ctrl_q.reset_cleared) begin
            ctrl_d.count = ctrl_q.count + 1'b1;
            if (ctrl_q.count == count_t'(ZeroizeCycles - 1)) begin
              ctrl_d.reset_cleared = 1'b1;
              ctrl_d.count = '0;
            end
          end else if (ctrl_q.queued && !ctrl_q.queued_killed) begin
            ctrl_d.queued = dispatch_take;
            ctrl_d.bank = ctrl_q.queued_bank;
            ctrl_d.killed = 1'b0;
            ctrl_d.secret = 1'b0;
            ctrl_d.state = StHeader;
            ctrl_d.count = '0;
            ctrl_d.point_bad = 1'b0;
            ctrl_d.signature_bad = 1'b0;
            ctrl_d.scalar_bad = 1'b0;
          end else if (ctrl_q.queued_killed && done_ready_i) begin
            // A killed queued job reports done without running
            ctrl_d.queued = dispatch_take;
            ctrl_d.queued_killed = 1'b0;
          end
        end

        StHeader: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (ctrl_q.count == count_t'(1)) begin
            ctrl_d.op = job_word.op;
            ctrl_d.curve = job_word.curve;
            ctrl_d.digest_bits = job_word.digest_bits;
            ctrl_d.a_minus_3 = (job_word.curve == CurveP256) || (job_word.curve == CurveP224);
            ctrl_d.secret = job_word.op inside {OpEcdsaSign, OpEcdh, OpKeyGen, OpKeyLoad,
                                                OpPointMul};
            ctrl_d.key_in_slot = job_word.flags[0] && (job_word.op inside {OpEcdsaSign, OpEcdh});
            ctrl_d.slot = job_word.slot;
            ctrl_d.context_id = job_word.context_id;
            ctrl_d.usage = '{ecdh: job_word.flags[2], sign: job_word.flags[1]};
          end else if (ctrl_q.count == count_t'(2)) begin
            ctrl_d.words_p = size_word.words_p;
            ctrl_d.words_n = size_word.words_n;
            ctrl_d.digest_words = size_word.digest_words;
            ctrl_d.key_generation = size_word.key_generation;
          end else if (ctrl_q.count == count_t'(3)) begin
            ctrl_d.header = ram_rdata;
          end else if (ctrl_q.count == count_t'(HeaderLast)) begin
            ctrl_d.count = '0;
            if (ctrl_q.op == OpNop || !supported || !header_ok) begin
              ctrl_d.state = StFinish;
            end else if (ctrl_q.secret) begin
              ctrl_d.count = count_t'(HeaderSeed);
            end else begin
              ctrl_d.state = StSetup;
            end
          end else if (ctrl_q.count == count_t'(HeaderSeed)) begin
            ctrl_d.count = seed_take ? count_t'(HeaderStart) : ctrl_q.count;
          end else if (ctrl_q.count == count_t'(HeaderStart)) begin
            ctrl_d.state = StSetup;
            ctrl_d.count = '0;
          end
        end

        StSetup: begin
          if (setup_done) begin
            if (loaded) begin
              ctrl_d.a_minus_3 = setup_a_minus_3;
            end
            ctrl_d.state = StStep;
            ctrl_d.step  = '0;
            ctrl_d.count = '0;
          end
        end

        StStep: begin
          ctrl_d.count = '0;
          if (!seq_busy_i) begin
            unique case (step.kind)
              StepKindCopy: ctrl_d.state = StCopy;
              StepKindOne, StepKindMove, StepKindScalar, StepKindZero: begin
                ctrl_d.state = StStream;
                ctrl_d.all_zero = 1'b1;
              end
              StepKindCall: ctrl_d.state = StCall;
              StepKindFail: ctrl_d.step = ctrl_q.step + 1'b1;
              StepKindRandom: ctrl_d.state = StRandom;
              StepKindSecret: ctrl_d.state = StSecret;
              StepKindStore: ctrl_d.state = StStore;
              StepKindBlind: ctrl_d.state = StBlind;
              StepKindCofactor: begin
                ctrl_d.state = StStream;
                ctrl_d.all_zero = 1'b1;
              end
              StepKindKeyWrite: begin
                ctrl_d.state = StKey;
                ctrl_d.key_phase = 2'd0;
              end
              StepKindKeyCommit, StepKindKeyRead: begin
                ctrl_d.state = StKey;
                ctrl_d.key_phase = 2'd2;
              end
              default: ctrl_d.state = StFinish;
            endcase
          end
        end

        StCopy: begin
          if (copy_done) begin
            unique case (step.flag)
              StepFlagPoint: ctrl_d.point_bad = ctrl_q.point_bad || !copy_less;
              StepFlagSignature: begin
                ctrl_d.signature_bad = ctrl_q.signature_bad || !copy_less || !copy_nonzero;
              end
              StepFlagScalar: ctrl_d.scalar_bad = !copy_less || !copy_nonzero;
              StepFlagOrder: begin
                ctrl_d.order_below_field = (ctrl_q.words_n < ctrl_q.words_p) ||
                    ((ctrl_q.words_n == ctrl_q.words_p) && copy_less);
              end
              default: ;
            endcase
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
          end
        end

        StStream: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (stream_data && step.kind == StepKindZero) begin
            ctrl_d.all_zero = ctrl_q.all_zero && chunk_zero;
          end
          if (stream_last) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
            ctrl_d.count = '0;
          end
          // A zero r or s of a signature starts the table over with a new nonce. This depends
          // only on the random words drawn.
          if (stream_last && step.flag == StepFlagRedraw && ctrl_q.all_zero && chunk_zero) begin
            ctrl_d.step = step_index_t'(step.dst);
          end
        end

        StRandom: begin
          if (random_done) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
          end
        end

        // The scalar register finishes the higher chunks of a secret load on its own, so the
        // load ends in the wait of the blinding step
        StSecret, StStore: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (secret_last) begin
            ctrl_d.state = StBlind;
            ctrl_d.count = count_t'(1);
          end else if (store_last) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
            ctrl_d.count = '0;
          end
        end

        // One start pulse, then a wait until the preparation is over. Busy rises in the cycle
        // after the pulse, so it is looked at from the second cycle on.
        StBlind: begin
          ctrl_d.count = count_t'(1);
          if (ctrl_q.count == count_t'(2) && !scalar_blind_busy) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
            ctrl_d.count = '0;
          end else if (ctrl_q.count != '0) begin
            ctrl_d.count = count_t'(2);
          end
        end

        // Each word is read from the register file, held, and offered until taken. After the
        // last request we wait for its answer, which comes two cycles after the take.
        StKey: begin
          unique case (ctrl_q.key_phase)
            2'd0, 2'd1: ctrl_d.key_phase = ctrl_q.key_phase + 1'b1;
            2'd2: begin
              if (key_take && key_read) begin
                ctrl_d.key_phase = 2'd3;
              end else if (key_take) begin
                ctrl_d.key_phase = key_last_word ? 2'd3 : 2'd0;
                ctrl_d.count = key_last_word ? '0 : ctrl_q.count + 1'b1;
              end
            end
            // A read waits for each answer before it asks for the next word
            default: begin
              if (key_read) begin
                if (key_answer) begin
                  ctrl_d.key_phase = 2'd2;
                  ctrl_d.count = ctrl_q.count + 1'b1;
                  if (key_last_word) begin
                    ctrl_d.state = StStep;
                    ctrl_d.step  = ctrl_q.step + 1'b1;
                    ctrl_d.count = '0;
                  end
                end
              end else begin
                ctrl_d.count = ctrl_q.count + 1'b1;
                if (key_settled) begin
                  ctrl_d.state = StStep;
                  ctrl_d.step  = ctrl_q.step + 1'b1;
                  ctrl_d.count = '0;
                end
              end
            end
          endcase
        end

        StCall: begin
          if (call_ready_i) begin
            ctrl_d.state = StCallWait;
          end
        end

        StCallWait: begin
          if (seq_done_i) begin
            ctrl_d.state = StSettle;
            ctrl_d.count = '0;
          end
        end

        // A check closes in the cycle after the routine's done, which the sequencer raises only
        // after the routine's last compare flags are out
        StSettle: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (ctrl_q.count == count_t'(SettleCycles - 1)) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
            ctrl_d.count = '0;
          end
        end
        StFinish: begin
          if (ctrl_q.count != '0 || finish_edge) begin
            ctrl_d.count = ctrl_q.count + 1'b1;
            ctrl_d.quiet_wait = '0;
          end else begin
            ctrl_d.quiet_wait = ctrl_q.quiet_wait + 1'b1;
          end
          if (ctrl_q.count == count_t'(ZeroizeCycles - 1)) begin
            ctrl_d.state = StDone;
            ctrl_d.count = '0;
            ctrl_d.done_status = final_status;
            ctrl_d.result_words = (final_status == StatusOk) ? result_words : '0;
          end
        end

        StDone: begin
          if (done_ready_i) begin
            ctrl_d.state  = StIdle;
            ctrl_d.killed = 1'b0;
          end
        end

        default: begin
          ctrl_d.state = StFinish;
          ctrl_d.count = '0;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '0;
      ctrl_parity_q <= 1'b0;
    end else begin
      ctrl_q <= ctrl_d;
      ctrl_parity_q <= ^ctrl_d;
    end
  end
  assign parity_error_o = parity_any;

  // Zeroize. The register file is also cleared at job start, because its words are not reset.
  assign seq_abort_o = finish_edge;
  assign mul_zeroize_o = finish_edge || (post_reset && ctrl_q.count == '0);
  assign zeroize_o = finish_edge || post_reset ||
      ((ctrl_q.state == StFinish) && (ctrl_q.count != '0)) ||
      (ctrl_q.state == StHeader && ctrl_q.count == '0);
  assign scalar_clear = (ctrl_q.state == StFinish);
  assign chk_clear_o = (ctrl_q.state == StIdle) && ctrl_q.reset_cleared && ctrl_q.queued &&
      !ctrl_q.queued_killed;


  assign dispatch_ready_o = !ctrl_q.queued;
  assign kill_ready_o = 1'b1;
  assign release_ready_o = 1'b1;
  assign busy_o = (ctrl_q.state != StIdle);

  always_comb begin
    done_valid_o = 1'b0;
    done_o = '0;
    if (ctrl_q.state == StDone) begin
      done_valid_o  = 1'b1;
      done_o.bank   = ctrl_q.bank;
      done_o.status = ctrl_q.done_status;
      done_o.result_words = ctrl_q.result_words;
    end else if (ctrl_q.state == StIdle && ctrl_q.reset_cleared && ctrl_q.queued_killed) begin
      done_valid_o  = 1'b1;
      done_o.bank   = ctrl_q.queued_bank;
      done_o.status = ctrl_q.queued_kill_status;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_busy |-> ctrl_q.state == StCopy ||
                   ctrl_q.state == StFinish)
  else $error("copy engine running outside a copy step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) random_busy |-> ctrl_q.state ==
                   StRandom || ctrl_q.state == StFinish)
  else $error("random fill running outside a random step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      done_o
  ))
  else $error("done withdrawn before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) call_valid_o && !call_ready_i &&
                   !abort_job |=> call_valid_o && $stable(
      call_o
  ))
  else $error("call withdrawn before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (host_rd_valid_o || host_wr_valid_o)
                   |-> !seq_busy_i)
  else $error("register file access while the sequencer runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && done_o.status != StatusOk
                   |-> done_o.result_words == '0)
  else $error("result words reported for a failed job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_take |-> !ctrl_q.queued)
  else $error("dispatch while a job is queued");
`endif

endmodule
