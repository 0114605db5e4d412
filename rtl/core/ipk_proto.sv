// Job controller of one core.
// We take a dispatched job from the staging bank, set up the curve in the multiplier, the ALU
// and the check unit, and run the operation as a fixed list of steps: operand copies with
// range checks, register moves and ipk_seq routine calls. The list depends only on the
// operation, so the step order is public. At the end of every job, whatever its status, we
// zeroize the register file, the scalar register and the units and then report done.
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
    input  word_t       rom_data_i,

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
  localparam int unsigned SettleCycles = 8;
  localparam int unsigned ZeroizeCycles = 24;
  localparam int unsigned ConstItems = 8;
  localparam word_t PublicSeed = 64'h9e37_79b9_7f4a_7c15;

  // Register allocation of the microcode
  localparam rf_addr_t RegOneP = 5'd0;
  localparam rf_addr_t RegA = 5'd1;
  localparam rf_addr_t RegB = 5'd2;
  localparam rf_addr_t RegB3 = 5'd3;
  localparam rf_addr_t RegR2P = 5'd4;
  localparam rf_addr_t RegR2N = 5'd5;
  localparam rf_addr_t RegX1 = 5'd6;
  localparam rf_addr_t RegY1 = 5'd7;
  localparam rf_addr_t RegZ1 = 5'd8;
  localparam rf_addr_t RegX2 = 5'd9;
  localparam rf_addr_t RegY2 = 5'd10;
  localparam rf_addr_t RegZ2 = 5'd11;
  localparam rf_addr_t RegGx = 5'd18;
  localparam rf_addr_t RegGy = 5'd19;
  localparam rf_addr_t RegQx = 5'd20;
  localparam rf_addr_t RegQy = 5'd21;
  localparam rf_addr_t RegS0 = 5'd28;
  localparam rf_addr_t RegS1 = 5'd29;
  localparam rf_addr_t RegS2 = 5'd30;
  localparam rf_addr_t RegS3 = 5'd31;

  typedef logic [StepBits-1:0] step_index_t;
  typedef logic [CountBits-1:0] count_t;
  typedef logic [DegreeBits-1:0] bit_length_t;

  typedef enum logic [3:0] {
    StIdle,
    StHeader,
    StConfig,
    StConst,
    StConfigWait,
    StStep,
    StCopy,
    StStream,
    StCompare,
    StCall,
    StCallWait,
    StSettle,
    StFinish,
    StDone
  } state_e;

  typedef enum logic [3:0] {
    StepCopy,
    StepOne,
    StepFail,
    StepCall,
    StepMove,
    StepScalar,
    StepZero,
    StepCompare,
    StepEnd
  } step_kind_e;

  typedef enum logic [2:0] {
    OperandDigest,
    OperandR,
    OperandS,
    OperandQx,
    OperandQy
  } operand_e;

  typedef enum logic [1:0] {
    FlagNone,
    FlagPoint,
    FlagSignature
  } flag_e;

  typedef enum logic [1:0] {
    BoundNone,
    BoundWindowsP,
    BoundWindowsN,
    BoundBitsN
  } bound_e;

  typedef struct packed {
    step_kind_e   kind;
    operand_e     operand;
    flag_e        flag;
    seq_routine_e routine;
    bound_e       bound;
    logic         checked;
    check_t       check;
    rf_addr_t     src;
    rf_addr_t     dst;
    logic         order;
    logic         bank;
    status_e      status;
  } step_t;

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
    logic [63:0] header;
    bit_length_t bits_p;
    bit_length_t bits_n;
    logic        point_bad;
    logic        signature_bad;
    logic        accumulator;
    logic        equal_plain;
    logic        equal_shifted;
    logic        carry;
    logic        a_minus_3;
  } ctrl_t;

  ctrl_t ctrl_q, ctrl_d;
  logic  ctrl_parity_q;
  step_t step;
  word_t ram_rdata;

  // Verification on a prime curve of cofactor 1
  function automatic step_t verify_step(step_index_t index);
    step_t s;
    s = '0;
    s.kind = StepEnd;
    s.status = StatusOk;
    unique case (index)
      5'd0: begin
        s.kind = StepCopy;
        s.operand = OperandDigest;
        s.dst = RegS0;
      end
      5'd1: begin
        s.kind = StepCopy;
        s.operand = OperandR;
        s.flag = FlagSignature;
        s.dst = RegS1;
      end
      5'd2: begin
        s.kind = StepCopy;
        s.operand = OperandS;
        s.flag = FlagSignature;
        s.dst = RegS2;
      end
      5'd3: begin
        s.kind = StepCopy;
        s.operand = OperandQx;
        s.flag = FlagPoint;
        s.dst = RegX1;
      end
      5'd4: begin
        s.kind = StepCopy;
        s.operand = OperandQy;
        s.flag = FlagPoint;
        s.dst = RegY1;
      end
      5'd5: begin
        s.kind = StepOne;
        s.dst  = RegZ1;
      end
      5'd6: begin
        s.kind   = StepFail;
        s.flag   = FlagPoint;
        s.status = StatusPointInvalid;
      end
      5'd7: begin
        s.kind = StepCall;
        s.routine = RtToMontP;
      end
      5'd8: begin
        s.kind = StepMove;
        s.src  = RegX1;
        s.dst  = RegX2;
      end
      5'd9: begin
        s.kind = StepMove;
        s.src  = RegY1;
        s.dst  = RegY2;
      end
      5'd10: begin
        s.kind   = StepFail;
        s.flag   = FlagSignature;
        s.status = StatusSigInvalid;
      end
      5'd11: begin
        s.kind = StepCall;
        s.routine = RtVerifyScalars;
        s.bound = BoundWindowsN;
      end
      5'd12: begin
        s.kind  = StepScalar;
        s.src   = RegS0;
        s.order = 1'b1;
        s.bank  = 1'b0;
      end
      5'd13: begin
        s.kind  = StepScalar;
        s.src   = RegS1;
        s.order = 1'b1;
        s.bank  = 1'b1;
      end
      5'd14: begin
        s.kind = StepMove;
        s.src  = RegX2;
        s.dst  = RegQx;
      end
      5'd15: begin
        s.kind = StepMove;
        s.src  = RegY2;
        s.dst  = RegQy;
      end
      5'd16: begin
        s.kind = StepMove;
        s.src  = RegZ2;
        s.dst  = RegGx;
      end
      5'd17: begin
        s.kind = StepMove;
        s.src  = RegS3;
        s.dst  = RegGy;
      end
      5'd18: begin
        s.kind = StepCall;
        s.routine = RtJointMul;
        s.bound = BoundBitsN;
      end
      5'd19: begin
        s.kind = StepZero;
        s.src = RegZ1;
        s.status = StatusSigInvalid;
      end
      5'd20: begin
        s.kind = StepMove;
        s.src  = RegX1;
        s.dst  = RegS3;
      end
      5'd21: begin
        s.kind = StepMove;
        s.src  = RegZ1;
        s.dst  = RegY1;
      end
      5'd22: begin
        s.kind = StepCall;
        s.routine = RtInvP;
        s.bound = BoundWindowsP;
      end
      5'd23: begin
        s.kind = StepMove;
        s.src  = RegX1;
        s.dst  = RegS1;
      end
      5'd24: begin
        s.kind = StepMove;
        s.src  = RegS3;
        s.dst  = RegS2;
      end
      5'd25: begin
        s.kind = StepCall;
        s.routine = RtMulP;
      end
      5'd26: begin
        s.kind = StepMove;
        s.src  = RegS0;
        s.dst  = RegS1;
      end
      5'd27: begin
        s.kind = StepOne;
        s.dst  = RegS2;
      end
      5'd28: begin
        s.kind = StepCall;
        s.routine = RtMulP;
      end
      5'd29: begin
        s.kind = StepCompare;
        s.src = RegS0;
        s.status = StatusSigInvalid;
      end
      default: begin
        s.kind = StepEnd;
      end
    endcase
    return s;
  endfunction

  assign step = verify_step(ctrl_q.step);

  // Curve and operand geometry
  stage_addr_t address_p;
  stage_addr_t address_n;
  stage_addr_t address_operand;
  word_count_t chunks_p;
  word_count_t chunks_n;
  word_count_t compare_words;
  word_count_t step_chunks;
  bit_length_t digest_shift;
  logic digest_longer;

  assign address_p = StageCurveAddr + stage_addr_t'(1);
  assign address_n = StageCurveAddr + stage_addr_t'(1) + stage_addr_t'(ctrl_q.words_p) * stage_addr_t'(5);
  assign chunks_p = (ctrl_q.words_p + word_count_t'(3)) >> 2;
  assign chunks_n = (ctrl_q.words_n + word_count_t'(3)) >> 2;
  assign compare_words = (ctrl_q.words_n > ctrl_q.words_p) ? ctrl_q.words_n : ctrl_q.words_p;
  assign step_chunks = step.order ? chunks_n : chunks_p;
  assign digest_longer = ctrl_q.digest_bits > 16'(ctrl_q.bits_n);
  assign digest_shift = digest_longer ? bit_length_t'(ctrl_q.digest_bits - 16'(ctrl_q.bits_n)) : '0;

  always_comb begin
    address_operand = StageOperandAddr;
    unique case (step.operand)
      OperandDigest: address_operand = StageOperandAddr;
      OperandR: address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words);
      OperandS:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words) +
          stage_addr_t'(ctrl_q.words_n);
      OperandQx:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words) +
          stage_addr_t'(ctrl_q.words_n) * stage_addr_t'(2);
      OperandQy:
      address_operand = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words) +
          stage_addr_t'(ctrl_q.words_n) * stage_addr_t'(2) + stage_addr_t'(ctrl_q.words_p);
      default: address_operand = StageOperandAddr;
    endcase
  end

  // Operand copy engine
  copy_cmd_t copy_cmd;
  logic copy_start;
  logic copy_busy;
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
    if (step.operand == OperandDigest) begin
      copy_cmd.words = ctrl_q.words_n;
      copy_cmd.in_words = ctrl_q.digest_words;
      copy_cmd.top_bits = (ctrl_q.digest_bits[5:0] == '0) ? 7'd64 : {1'b0, ctrl_q.digest_bits[5:0]};
      copy_cmd.word_shift = word_count_t'(digest_shift >> 6);
      copy_cmd.bit_shift = digest_shift[5:0];
    end else if (step.operand inside {OperandR, OperandS}) begin
      copy_cmd.words = ctrl_q.words_n;
      copy_cmd.in_words = ctrl_q.words_n;
      copy_cmd.compare = 1'b1;
      copy_cmd.modulus = address_n;
    end else begin
      copy_cmd.words = ctrl_q.words_p;
      copy_cmd.in_words = ctrl_q.words_p;
      copy_cmd.compare = 1'b1;
      copy_cmd.modulus = address_p;
    end
  end

  assign copy_start = (ctrl_q.state == StStep) && (step.kind == StepCopy) && !seq_busy_i &&
      !chk_error_i && !ctrl_q.killed;

  ipk_proto_copy #(
      .cmd_t  (copy_cmd_t),
      .rf_wr_t(rf_wr_t)
  ) u_copy (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (copy_start),
      .cmd_i        (copy_cmd),
      .busy_o       (copy_busy),
      .done_o       (copy_done),
      .less_o       (copy_less),
      .nonzero_o    (copy_nonzero),
      .ram_valid_o  (copy_ram_valid),
      .ram_addr_o   (copy_ram_addr),
      .ram_rdata_i  (ram_rdata),
      .rf_wr_valid_o(copy_wr_valid),
      .rf_wr_o      (copy_wr)
  );

  // Staging RAM
  logic core_ram_valid;
  logic core_ram_write;
  stage_addr_t core_ram_addr;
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
      .core_wdata_i         ('0),
      .core_rdata_o         (ram_rdata)
  );

  // Scalar register
  logic scalar_load;
  logic scalar_clear;

  ipk_proto_scalar #(
      .cfg_t       (cfg_t),
      .scalar_req_t(scalar_req_t),
      .scalar_rsp_t(scalar_rsp_t)
  ) u_scalar (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (scalar_clear),
      .cfg_valid_i  (cfg_valid_o),
      .cfg_i        (cfg_o),
      .load_valid_i (scalar_load),
      .load_public_i(1'b1),
      .load_bank_i  (step.bank),
      .load_chunk_i (ScalarChunkBits'(ctrl_q.count - 1'b1)),
      .load_data_i  (host_rd_data_i),
      .load_mask_i  ('0),
      .scalar_req_i (scalar_req_i),
      .scalar_rsp_o (scalar_rsp_o)
  );

  // Header checks
  stage_job_word_t job_word;
  stage_size_word_t size_word;
  logic header_ok;
  logic supported;
  logic [3:0] header_field;
  logic [3:0] header_wp;
  logic [3:0] header_wn;

  // Slot, flags, context and key generation are for operations not built yet
  logic unused_header;
  assign unused_header = ^{job_word.spare_hi, job_word.context_id, job_word.spare_lo, job_word.slot,
                           job_word.flags, size_word.spare, size_word.key_generation};

  assign job_word = stage_job_word_t'(ram_rdata);
  assign size_word = stage_size_word_t'(ram_rdata);
  assign header_field = ctrl_q.header[3:0];
  assign header_wp = ctrl_q.header[11:8];
  assign header_wn = ctrl_q.header[15:12];
  assign header_ok = (header_field == 4'd0) && (ctrl_q.header[7:4] == '0) &&
      (header_wp == ctrl_q.words_p) && (header_wn == ctrl_q.words_n) &&
      (ctrl_q.words_p >= 4'd2) && (32'(ctrl_q.words_p) <= MaxWords) &&
      (ctrl_q.words_n >= 4'd2) && (32'(ctrl_q.words_n) <= MaxWords) &&
      (ctrl_q.header[63:16] == '0);
  assign supported = (ctrl_q.op == OpEcdsaVerify) &&
      (ctrl_q.curve == CurveP256 || ctrl_q.curve == CurveP224);

  // Bit length of a top word, by position of the highest set bit
  function automatic logic [6:0] word_bits(word_t value);
    logic [6:0] length;
    length = '0;
    for (int unsigned i = 0; i < WordBits; i++) begin
      if (value[i]) begin
        length = 7'(i + 1);
      end
    end
    return length;
  endfunction

  function automatic bit_length_t element_bits(word_count_t words, word_t top);
    return bit_length_t'({words - 1'b1, 6'd0}) + bit_length_t'(word_bits(top));
  endfunction

  // Configuration sequence: mode, p, n, seed, start. Words of p and n are read from the
  // staged table one cycle before they go out on the bus.
  typedef enum logic [2:0] {
    ConfigMode,
    ConfigP,
    ConfigN,
    ConfigSeed,
    ConfigStart,
    ConfigEnd
  } config_phase_e;

  config_phase_e config_phase;
  word_count_t config_word;
  logic config_read;
  curve_mode_t curve_mode;

  // count holds {phase, word, read slot}
  assign config_phase = config_phase_e'(ctrl_q.count[7:5]);
  assign config_word  = ctrl_q.count[4:1];
  assign config_read  = !ctrl_q.count[0];

  always_comb begin
    curve_mode = '0;
    curve_mode.field_mode = FieldPrime;
    curve_mode.words_p = ctrl_q.words_p;
    curve_mode.words_n = ctrl_q.words_n;
  end

  always_comb begin
    cfg_valid_o = 1'b0;
    cfg_o = '0;
    if (ctrl_q.state == StConfig) begin
      unique case (config_phase)
        ConfigMode: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgMode;
          cfg_o.data  = word_t'(curve_mode);
        end
        ConfigP: begin
          cfg_valid_o = !config_read;
          cfg_o.sel   = CfgModP;
          cfg_o.index = config_word;
          cfg_o.data  = ram_rdata;
        end
        ConfigN: begin
          cfg_valid_o = !config_read;
          cfg_o.sel   = CfgModN;
          cfg_o.index = config_word;
          cfg_o.data  = ram_rdata;
        end
        ConfigSeed: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgSeed;
          cfg_o.data  = PublicSeed;
        end
        ConfigStart: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgStart;
        end
        default: begin
          cfg_valid_o = 1'b0;
        end
      endcase
    end
  end

  // Constants from the curve ROM, one word a cycle. G is parked in z2 and s3 because the
  // inversion inside RtVerifyScalars uses gx and gy for its window table.
  curve_item_e const_item;
  rf_addr_t const_register;
  logic const_order;
  logic [2:0] const_index;
  word_count_t const_word;

  assign const_index = ctrl_q.count[6:4];
  assign const_word  = ctrl_q.count[3:0];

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

  assign rom_curve_o = ctrl_q.curve;
  assign rom_item_o  = const_item;
  assign rom_word_o  = const_word;

  // Register file stream steps: move, scalar load, zero test, constant one
  logic stream_read;
  logic stream_data;
  chunk_index_t stream_chunk;
  logic chunk_zero;

  assign stream_read = (ctrl_q.state == StStream) && (ctrl_q.count < count_t'(step_chunks)) &&
      (step.kind inside {StepMove, StepScalar, StepZero});
  assign stream_data = (ctrl_q.state == StStream) && (ctrl_q.count != '0) &&
      (step.kind inside {StepMove, StepScalar, StepZero});
  assign stream_chunk = chunk_index_t'(ctrl_q.count - 1'b1);
  assign chunk_zero = (host_rd_data_i == '0);
  assign scalar_load = stream_data && (step.kind == StepScalar);

  // Final compare of the affine x with r and r + n
  word_t compare_r_q;
  word_t compare_x_q;
  word_t compare_x;
  logic [1:0] compare_slot;
  word_count_t compare_index;
  logic [WordBits:0] compare_sum;

  assign compare_slot = ctrl_q.count[1:0];
  assign compare_index = ctrl_q.count[5:2];
  assign compare_x = host_rd_data_i[compare_index[1:0]*WordBits+:WordBits];
  assign compare_sum = {1'b0, compare_r_q} + {1'b0, (compare_index < ctrl_q.words_n) ?
                                                         ram_rdata : word_t'(0)} +
      (WordBits + 1)'(ctrl_q.carry);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_r_q <= '0;
      compare_x_q <= '0;
    end else if (ctrl_q.state == StCompare && compare_slot == 2'd1) begin
      compare_r_q <= (compare_index < ctrl_q.words_n) ? ram_rdata : '0;
      compare_x_q <= (compare_index < ctrl_q.words_p) ? compare_x : '0;
    end
  end

  // Staging and register file accesses of the controller
  always_comb begin
    core_ram_valid = 1'b0;
    core_ram_write = 1'b0;
    core_ram_addr = '0;
    host_rd_valid_o = 1'b0;
    host_rd_o = '0;
    host_wr_valid_o = 1'b0;
    host_wr_o = '0;

    unique case (ctrl_q.state)
      StHeader: begin
        core_ram_valid = (ctrl_q.count < count_t'(3));
        unique case (ctrl_q.count)
          count_t'(0): core_ram_addr = StageJobAddr;
          count_t'(1): core_ram_addr = StageSizeAddr;
          default: core_ram_addr = StageCurveAddr;
        endcase
      end
      StConfig: begin
        if (config_read && config_phase == ConfigP) begin
          core_ram_valid = 1'b1;
          core_ram_addr  = address_p + stage_addr_t'(config_word);
        end else if (config_read && config_phase == ConfigN) begin
          core_ram_valid = 1'b1;
          core_ram_addr  = address_n + stage_addr_t'(config_word);
        end
      end
      StConst: begin
        host_wr_valid_o = 1'b1;
        host_wr_o.addr = const_register;
        host_wr_o.chunk = chunk_index_t'(const_word >> 2);
        host_wr_o.word_enable = ChunkWords'(1) << const_word[1:0];
        host_wr_o.data = {ChunkWords{rom_data_i}};
      end
      StCopy: begin
        core_ram_valid = copy_ram_valid;
        core_ram_addr = copy_ram_addr;
        host_wr_valid_o = copy_wr_valid;
        host_wr_o = copy_wr;
      end
      StStream: begin
        host_rd_valid_o = stream_read;
        host_rd_o.addr  = step.src;
        host_rd_o.chunk = chunk_index_t'(ctrl_q.count);
        if (step.kind == StepMove) begin
          host_wr_valid_o = stream_data;
          host_wr_o.addr = step.dst;
          host_wr_o.chunk = stream_chunk;
          host_wr_o.word_enable = '1;
          host_wr_o.data = host_rd_data_i;
        end else if (step.kind == StepOne) begin
          host_wr_valid_o = (ctrl_q.count < count_t'(step_chunks));
          host_wr_o.addr = step.dst;
          host_wr_o.chunk = chunk_index_t'(ctrl_q.count);
          host_wr_o.word_enable = '1;
          host_wr_o.data = chunk_t'(ctrl_q.count == '0);
        end
      end
      StCompare: begin
        if (compare_slot == 2'd0) begin
          core_ram_valid = 1'b1;
          core_ram_addr = StageOperandAddr + stage_addr_t'(ctrl_q.digest_words) +
              stage_addr_t'(compare_index);
          host_rd_valid_o = 1'b1;
          host_rd_o.addr = step.src;
          host_rd_o.chunk = chunk_index_t'(compare_index >> 2);
        end else if (compare_slot == 2'd1) begin
          core_ram_valid = 1'b1;
          core_ram_addr  = address_n + stage_addr_t'(compare_index);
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
      BoundWindowsP: call_bound = loop_count_t'((ctrl_q.bits_p + bit_length_t'(3)) >> 2);
      BoundWindowsN: call_bound = loop_count_t'((ctrl_q.bits_n + bit_length_t'(3)) >> 2);
      BoundBitsN: call_bound = loop_count_t'(ctrl_q.bits_n);
      default: call_bound = '0;
    endcase
  end

  assign call_valid_o = (ctrl_q.state == StCall);
  assign call_o.routine = step.routine;
  assign call_o.secret = 1'b0;
  assign call_o.bound = call_bound;
  // Call flag 0 selects the point formulas for a = p - 3, which every ROM prime curve has
  assign call_o.flags = CallFlagBits'(ctrl_q.a_minus_3);
  assign check_valid_o = call_valid_o && call_ready_i && step.checked;
  assign check_o = step.check;
  assign check_close_o = (ctrl_q.state == StSettle) && step.checked &&
      (ctrl_q.count == count_t'(SettleCycles - 1));

  // Unsupported jobs and bad headers are reported through the check unit
  logic header_status;

  assign header_status = (ctrl_q.op != OpNop);

  logic header_fail;
  status_e header_fail_status;

  assign header_fail = (ctrl_q.state == StHeader) && (ctrl_q.count == count_t'(4)) &&
      header_status && (!supported || !header_ok);
  assign header_fail_status = !supported ? StatusBadDescriptor : StatusCurveInvalid;

  // Step failures raised here
  logic flag_failed;
  logic step_fail;

  assign flag_failed = (step.flag == FlagPoint) ? ctrl_q.point_bad : ctrl_q.signature_bad;

  always_comb begin
    step_fail = 1'b0;
    fail_status_o = header_fail ? header_fail_status : step.status;
    if (ctrl_q.state == StStep && !seq_busy_i && step.kind == StepFail) begin
      step_fail = flag_failed;
    end else if (ctrl_q.state == StStream && step.kind == StepZero &&
                 ctrl_q.count == count_t'(step_chunks)) begin
      step_fail = ctrl_q.accumulator && chunk_zero;
    end else if (ctrl_q.state == StCompare && compare_slot == 2'd2 &&
                 compare_index == compare_words - 1'b1) begin
      step_fail = !((ctrl_q.equal_plain && compare_x_q == compare_r_q) ||
                    (ctrl_q.equal_shifted && compare_x_q == compare_sum[WordBits-1:0] &&
                     !compare_sum[WordBits]));
    end
  end

  assign fail_valid_o = step_fail || header_fail;

  // The sequencer is stopped and the units cleared on one edge, in a cycle with no unit request
  // pending. A zeroize drops the units' ready, so in any other cycle the abort would withdraw a
  // request that is being held, and a result in flight would reach a register no longer busy.
  logic units_quiet;
  logic finish_edge;

  assign units_quiet = !mul_req_valid_i && !alu_req_valid_i;
  assign finish_edge = (ctrl_q.state == StFinish) && (ctrl_q.count == '0) && units_quiet;

  // Controller
  logic abort_job;

  assign abort_job = (chk_error_i || ctrl_q.killed) &&
      !(ctrl_q.state inside {StIdle, StFinish, StDone});

  always_comb begin
    ctrl_d = ctrl_q;

    // Queue and kill bookkeeping
    if (dispatch_take) begin
      ctrl_d.queued = 1'b1;
      ctrl_d.queued_bank = dispatch_i.bank;
      ctrl_d.queued_killed = 1'b0;
    end
    if (kill_take) begin
      if (ctrl_q.state != StIdle && ctrl_q.state != StDone && kill_i.bank == ctrl_q.bank) begin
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
        StIdle: begin
          if (ctrl_q.queued && !ctrl_q.queued_killed) begin
            ctrl_d.queued = dispatch_take;
            ctrl_d.bank = ctrl_q.queued_bank;
            ctrl_d.killed = 1'b0;
            ctrl_d.state = StHeader;
            ctrl_d.count = '0;
            ctrl_d.point_bad = 1'b0;
            ctrl_d.signature_bad = 1'b0;
          end
        end

        StHeader: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (ctrl_q.count == count_t'(1)) begin
            ctrl_d.op = job_word.op;
            ctrl_d.curve = job_word.curve;
            ctrl_d.a_minus_3 = (job_word.curve == CurveP256) || (job_word.curve == CurveP224);
            ctrl_d.digest_bits = job_word.digest_bits;
          end else if (ctrl_q.count == count_t'(2)) begin
            ctrl_d.words_p = size_word.words_p;
            ctrl_d.words_n = size_word.words_n;
            ctrl_d.digest_words = size_word.digest_words;
          end else if (ctrl_q.count == count_t'(3)) begin
            ctrl_d.header = ram_rdata;
          end else if (ctrl_q.count == count_t'(4)) begin
            ctrl_d.count = '0;
            if (ctrl_q.op == OpNop) begin
              ctrl_d.state = StFinish;
            end else if (!supported) begin
              ctrl_d.state = StFinish;
            end else if (!header_ok) begin
              ctrl_d.state = StFinish;
            end else begin
              ctrl_d.state = StConfig;
            end
          end
        end

        StConfig: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          unique case (config_phase)
            ConfigMode, ConfigSeed: begin
              ctrl_d.count = {3'(config_phase) + 3'd1, 5'd0};
            end
            ConfigP: begin
              if (!config_read && config_word == ctrl_q.words_p - 1'b1) begin
                ctrl_d.bits_p = element_bits(ctrl_q.words_p, ram_rdata);
                ctrl_d.count  = {3'(ConfigN), 5'd0};
              end
            end
            ConfigN: begin
              if (!config_read && config_word == ctrl_q.words_n - 1'b1) begin
                ctrl_d.bits_n = element_bits(ctrl_q.words_n, ram_rdata);
                ctrl_d.count  = {3'(ConfigSeed), 5'd0};
              end
            end
            default: begin
              ctrl_d.state = StConst;
              ctrl_d.count = '0;
            end
          endcase
        end

        StConst: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (const_word == (const_order ? ctrl_q.words_n : ctrl_q.words_p) - 1'b1) begin
            ctrl_d.count = {1'b0, const_index + 3'd1, 4'd0};
            if (const_index == 3'(ConstItems - 1)) begin
              ctrl_d.state = StConfigWait;
              ctrl_d.count = '0;
            end
          end
        end

        StConfigWait: begin
          if (ctrl_q.count < count_t'(2)) begin
            ctrl_d.count = ctrl_q.count + 1'b1;
          end else if (!mul_cfg_busy_i && !alu_cfg_busy_i) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = '0;
            ctrl_d.count = '0;
          end
        end

        StStep: begin
          ctrl_d.count = '0;
          if (!seq_busy_i) begin
            unique case (step.kind)
              StepCopy: ctrl_d.state = StCopy;
              StepOne, StepMove, StepScalar, StepZero: begin
                ctrl_d.state = StStream;
                ctrl_d.accumulator = 1'b1;
              end
              StepCompare: begin
                ctrl_d.state = StCompare;
                ctrl_d.equal_plain = 1'b1;
                ctrl_d.equal_shifted = 1'b1;
                ctrl_d.carry = 1'b0;
              end
              StepCall: ctrl_d.state = StCall;
              StepFail: ctrl_d.step = ctrl_q.step + 1'b1;
              default:  ctrl_d.state = StFinish;
            endcase
          end
        end

        StCopy: begin
          if (copy_done) begin
            if (step.flag == FlagPoint) begin
              ctrl_d.point_bad = ctrl_q.point_bad || !copy_less;
            end else if (step.flag == FlagSignature) begin
              ctrl_d.signature_bad = ctrl_q.signature_bad || !copy_less || !copy_nonzero;
            end
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
          end
        end

        StStream: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (stream_data && step.kind == StepZero) begin
            ctrl_d.accumulator = ctrl_q.accumulator && chunk_zero;
          end
          if (ctrl_q.count == count_t'(step_chunks)) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
            ctrl_d.count = '0;
          end
        end

        StCompare: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (compare_slot == 2'd2) begin
            ctrl_d.equal_plain = ctrl_q.equal_plain && (compare_x_q == compare_r_q);
            ctrl_d.equal_shifted = ctrl_q.equal_shifted &&
                (compare_x_q == compare_sum[WordBits-1:0]);
            ctrl_d.carry = compare_sum[WordBits];
            ctrl_d.count = {2'b00, compare_index + 4'd1, 2'd0};
            if (compare_index == compare_words - 1'b1) begin
              ctrl_d.state = StStep;
              ctrl_d.step  = ctrl_q.step + 1'b1;
              ctrl_d.count = '0;
            end
          end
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

        StSettle: begin
          ctrl_d.count = ctrl_q.count + 1'b1;
          if (ctrl_q.count == count_t'(SettleCycles - 1)) begin
            ctrl_d.state = StStep;
            ctrl_d.step  = ctrl_q.step + 1'b1;
            ctrl_d.count = '0;
          end
        end

        StFinish: begin
          if (ctrl_q.count != '0 || units_quiet) begin
            ctrl_d.count = ctrl_q.count + 1'b1;
          end
          if (ctrl_q.count == count_t'(ZeroizeCycles - 1)) begin
            ctrl_d.state = StDone;
            ctrl_d.count = '0;
          end
        end

        StDone: begin
          if (done_ready_i && !ctrl_q.queued_killed) begin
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

    // A killed queued job reports done without running, after the running job's done
    if (ctrl_q.queued_killed && ctrl_q.state == StIdle && done_ready_i) begin
      ctrl_d.queued = dispatch_take;
      ctrl_d.queued_killed = 1'b0;
      ctrl_d.state = StIdle;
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

  assign parity_error_o = (^ctrl_q != ctrl_parity_q);

  // Status at the end of a job
  status_e final_status;
  always_comb begin
    if (ctrl_q.killed) begin
      final_status = ctrl_q.kill_status;
    end else if (chk_error_i) begin
      final_status = chk_status_i;
    end else begin
      final_status = StatusOk;
    end
  end

  // Outputs
  assign chk_clear_o = (ctrl_q.state == StIdle) && ctrl_q.queued && !ctrl_q.queued_killed;
  assign seq_abort_o = finish_edge;
  assign mul_zeroize_o = finish_edge;

  // The register file is also cleared at job start, because its words are not reset
  assign zeroize_o = finish_edge || ((ctrl_q.state == StFinish) && (ctrl_q.count != '0)) ||
      (ctrl_q.state == StHeader && ctrl_q.count == '0);
  assign scalar_clear = (ctrl_q.state == StFinish);

  // Verification needs neither key slots nor entropy
  logic unused_secret_ports;
  assign unused_secret_ports = ^{key_req_ready_i, key_rsp_valid_i, key_rsp_i, rng_valid_i, rng_i,
                                 entropy_fail_i};
  assign key_req_valid_o = 1'b0;
  assign key_req_o = '0;
  assign rng_ready_o = 1'b0;

  assign dispatch_ready_o = !ctrl_q.queued;
  assign kill_ready_o = 1'b1;
  assign release_ready_o = 1'b1;
  assign busy_o = (ctrl_q.state != StIdle);

  always_comb begin
    done_valid_o = 1'b0;
    done_o = '0;
    if (ctrl_q.state == StDone) begin
      done_valid_o = 1'b1;
      done_o.bank = ctrl_q.bank;
      done_o.status = final_status;
      done_o.result_words = '0;
    end else if (ctrl_q.state == StIdle && ctrl_q.queued_killed) begin
      done_valid_o = 1'b1;
      done_o.bank = ctrl_q.queued_bank;
      done_o.status = ctrl_q.queued_kill_status;
      done_o.result_words = '0;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_busy |-> ctrl_q.state == StCopy ||
                   ctrl_q.state == StFinish)
  else $error("copy engine running outside a copy step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && !done_ready_i |=>
                   done_valid_o && $stable(
      done_o
  ))
  else $error("done withdrawn before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) call_valid_o && !call_ready_i |=>
                   call_valid_o && $stable(
      call_o
  ))
  else $error("call withdrawn before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (host_rd_valid_o || host_wr_valid_o)
                   |-> !seq_busy_i)
  else $error("register file access while the sequencer runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && done_o.status != StatusOk
                   |-> done_o.result_words == '0)
  else $error("result words reported for a failed job");
`endif

endmodule
