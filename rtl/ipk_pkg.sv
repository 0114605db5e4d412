// Ilfracombe-PKA shared definitions
package ipk_pkg;

  // Configuration
  typedef struct packed {
    int unsigned num_cores;
    int unsigned num_rings;
    int unsigned num_contexts;
    int unsigned num_key_slots;
    int unsigned max_words;
    int unsigned rf_entries;
    int unsigned staging_words;
    int unsigned ucode_depth;
    int unsigned axi_addr_width;
    int unsigned axi_id_width;
    int unsigned reg_addr_width;
  } ipk_cfg_t;

  localparam ipk_cfg_t IpkCfg = '{
      num_cores: 4,
      num_rings: 16,
      num_contexts: 16,
      num_key_slots: 32,
      max_words: 9,
      rf_entries: 32,
      staging_words: 256,
      ucode_depth: 1024,
      axi_addr_width: 40,
      axi_id_width: 4,
      reg_addr_width: 16
  };

  // Widths
  localparam int unsigned WordBits = 64;
  localparam int unsigned ChunkBits = 256;
  localparam int unsigned ChunkWords = ChunkBits / WordBits;
  localparam int unsigned MaxWords = IpkCfg.max_words;
  localparam int unsigned MaxChunks = (MaxWords + ChunkWords - 1) / ChunkWords;
  localparam int unsigned ElemBits = MaxWords * WordBits;
  localparam int unsigned WordCountBits = 4;
  localparam int unsigned ChunkIndexBits = 2;
  localparam int unsigned DegreeBits = 10;
  localparam int unsigned RfAddrBits = $clog2(IpkCfg.rf_entries);
  localparam int unsigned CoreIdBits = $clog2(IpkCfg.num_cores);
  localparam int unsigned RingIdBits = $clog2(IpkCfg.num_rings);
  localparam int unsigned ContextIdBits = $clog2(IpkCfg.num_contexts);
  localparam int unsigned KeySlotBits = $clog2(IpkCfg.num_key_slots);
  localparam int unsigned StagingAddrBits = $clog2(IpkCfg.staging_words);
  localparam int unsigned UcodeAddrBits = $clog2(IpkCfg.ucode_depth);
  localparam int unsigned AxiAddrBits = IpkCfg.axi_addr_width;
  localparam int unsigned AxiIdBits = IpkCfg.axi_id_width;
  localparam int unsigned AxiDataBits = 64;
  localparam int unsigned RegAddrBits = IpkCfg.reg_addr_width;
  localparam int unsigned RegDataBits = 32;

  typedef logic [WordBits-1:0] word_t;
  typedef logic [ChunkBits-1:0] chunk_t;
  typedef logic [ElemBits-1:0] elem_t;
  typedef logic [WordCountBits-1:0] word_count_t;
  typedef logic [ChunkIndexBits-1:0] chunk_index_t;
  typedef logic [DegreeBits-1:0] degree_t;
  typedef logic [RfAddrBits-1:0] rf_addr_t;
  typedef logic [ContextIdBits-1:0] context_id_t;
  typedef logic [RingIdBits-1:0] ring_id_t;
  typedef logic [KeySlotBits-1:0] key_slot_t;
  typedef logic [AxiAddrBits-1:0] axi_addr_t;
  typedef logic [AxiIdBits-1:0] axi_id_t;

  // Job operations, as coded in the descriptor
  typedef enum logic [7:0] {
    OpNop         = 8'h00,
    OpEcdsaSign   = 8'h01,
    OpEcdsaVerify = 8'h02,
    OpEcdh        = 8'h03,
    OpKeyGen      = 8'h04,
    OpKeyLoad     = 8'h05,
    OpPointMul    = 8'h06,
    OpEddsaVerify = 8'h07
  } job_op_e;

  // Completion status
  typedef enum logic [7:0] {
    StatusOk            = 8'h00,
    StatusSigInvalid    = 8'h01,
    StatusBadDescriptor = 8'h02,
    StatusCurveInvalid  = 8'h03,
    StatusBounds        = 8'h04,
    StatusBusError      = 8'h05,
    StatusKeyPolicy     = 8'h06,
    StatusPointInvalid  = 8'h07,
    StatusScalarInvalid = 8'h08,
    StatusEntropyFail   = 8'h09,
    StatusFault         = 8'h0a,
    StatusAborted       = 8'h0b
  } status_e;

  // Curve selection, as coded in the descriptor
  typedef enum logic [7:0] {
    CurveLoaded = 8'h00,
    CurveP256 = 8'h01,
    CurveP224 = 8'h02,
    CurveB233 = 8'h03,
    CurveB283 = 8'h04,
    CurveEd25519 = 8'h05
  } curve_id_e;

  // Field arithmetic mode of a core, chosen at curve set-up.
  // BinaryFast reduces from the top and uses the one-cycle squarer.
  // BinaryMont is carry-less Montgomery with R = x^(64n), for
  // polynomials that the fast path cannot fold.
  typedef enum logic [1:0] {
    FieldPrime      = 2'd0,
    FieldBinaryFast = 2'd1,
    FieldBinaryMont = 2'd2
  } field_mode_e;

  // Modulus named by a field operation
  typedef enum logic {
    ModField = 1'b0,
    ModOrder = 1'b1
  } mod_sel_e;

  // Core curve set-up bus, written by ipk_proto, read by mul, alu and chk
  typedef enum logic [3:0] {
    CfgMode  = 4'd0,
    CfgModP  = 4'd1,
    CfgModN  = 4'd2,
    CfgSeed  = 4'd3,
    CfgStart = 4'd4
  } cfg_sel_e;

  typedef struct packed {
    field_mode_e field_mode;
    word_count_t words_p;
    word_count_t words_n;
    degree_t     m;
    degree_t     k1;
    degree_t     k2;
    degree_t     k3;
    logic        pentanomial;
    logic        edwards;
  } curve_mode_t;

  typedef struct packed {
    cfg_sel_e    sel;
    word_count_t index;
    word_t       data;
  } cfg_wr_t;

  // Register file ports
  typedef struct packed {
    rf_addr_t     addr;
    chunk_index_t chunk;
  } rf_rd_req_t;

  typedef struct packed {
    rf_addr_t              addr;
    chunk_index_t          chunk;
    logic [ChunkWords-1:0] word_enable;
    chunk_t                data;
  } rf_wr_t;

  // Multiplier operand chunks, one per cycle, chunk 0 first. A lead product gets its rows
  // ahead of the other context's.
  typedef struct packed {
    logic         lead;
    mod_sel_e     mod_sel;
    logic         plain;
    rf_addr_t     dst;
    chunk_index_t chunk;
    logic         last;
    chunk_t       a;
    chunk_t       b;
  } mul_req_t;

  typedef struct packed {
    rf_addr_t     dst;
    chunk_index_t chunk;
    logic         last;
    chunk_t       data;
    word_t        carry_word;
  } mul_rsp_t;

  // ALU
  typedef enum logic [3:0] {
    AluAdd    = 4'd0,
    AluSub    = 4'd1,
    AluDouble = 4'd2,
    AluXor    = 4'd3,
    AluSquare = 4'd4,
    AluMove   = 4'd5,
    AluSelect = 4'd6,
    AluSwap   = 4'd7,
    AluCmp    = 4'd8
  } alu_op_e;

  typedef struct packed {
    alu_op_e      op;
    mod_sel_e     mod_sel;
    rf_addr_t     dst;
    rf_addr_t     dst2;
    chunk_index_t chunk;
    logic         last;
    logic         share0;
    logic         share1;
    chunk_t       a;
    chunk_t       b;
  } alu_req_t;

  typedef struct packed {
    rf_addr_t     dst;
    chunk_index_t chunk;
    logic         last;
    chunk_t       data;
  } alu_rsp_t;

  typedef struct packed {
    logic equal;
    logic less;
    logic a_zero;
  } alu_flags_t;

  // Bus manager, between ipk_sched and ipk_dma
  localparam int unsigned DmaMaxWords = 128;
  localparam int unsigned DmaWordsBits = $clog2(DmaMaxWords + 1);
  localparam int unsigned DmaTagBits = 4;

  typedef struct packed {
    axi_addr_t               addr;
    logic [DmaWordsBits-1:0] words;
    context_id_t             context_id;
    logic [DmaTagBits-1:0]   tag;
  } dma_cmd_t;

  typedef struct packed {
    word_t                 data;
    logic [DmaTagBits-1:0] tag;
    logic                  last;
    logic                  error;
    logic                  bounds;
    axi_addr_t             error_addr;
  } dma_rd_data_t;

  typedef struct packed {
    word_t data;
    logic  last;
  } dma_wr_data_t;

  typedef struct packed {
    logic [DmaTagBits-1:0] tag;
    logic                  error;
    logic                  bounds;
    axi_addr_t             error_addr;
  } dma_wr_rsp_t;

  // One burst of a split command, internal to ipk_dma
  localparam int unsigned DmaBurstBeats = 16;

  typedef struct packed {
    axi_addr_t               addr;
    logic [DmaWordsBits-1:0] beats;
    logic [DmaTagBits-1:0]   tag;
    logic                    last;
    logic                    bounds;
  } dma_burst_t;

  // Address window of one context, the byte range [base, limit)
  typedef struct packed {
    axi_addr_t base;
    axi_addr_t limit;
  } dma_window_t;

  // Key slots
  localparam int unsigned KeyWords = MaxWords;
  localparam int unsigned KeyGenerationBits = 8;

  typedef enum logic [1:0] {
    KeyRead   = 2'd0,
    KeyWrite  = 2'd1,
    KeyCommit = 2'd2
  } key_op_e;

  typedef struct packed {
    logic ecdh;
    logic sign;
  } key_usage_t;

  typedef logic [KeyGenerationBits-1:0] key_generation_t;

  // Core access to a slot
  typedef struct packed {
    key_op_e         op;
    key_slot_t       slot;
    word_count_t     word;
    context_id_t     context_id;
    curve_id_e       curve;
    key_usage_t      usage;
    key_generation_t generation;
    word_t           data;
  } key_req_t;

  typedef struct packed {
    word_t data;
    logic  denied;
    logic  stale;
  } key_rsp_t;

  // Slot reservation by the scheduler at dispatch, or a wipe for a failed writer
  typedef struct packed {
    logic                  wipe;
    key_slot_t             slot;
    context_id_t           context_id;
    curve_id_e             curve;
    key_usage_t            usage;
    logic [CoreIdBits-1:0] core;
  } key_reserve_t;

  // Host key command
  typedef struct packed {
    logic      all;
    key_slot_t slot;
  } key_zeroize_t;

  // Slot metadata, no key bits
  typedef struct packed {
    logic            valid;
    logic            pending;
    context_id_t     owner;
    curve_id_e       curve;
    key_usage_t      usage;
    key_generation_t generation;
  } key_meta_t;

  // Entropy service to one core
  typedef struct packed {word_t data;} rng_rsp_t;

  // Sequencer
  localparam int unsigned LoopBits = 10;
  localparam int unsigned RoutineBits = 6;
  localparam int unsigned CallFlagBits = 4;
  localparam int unsigned WindowBits = 4;

  typedef logic [LoopBits-1:0] loop_count_t;

  // Routine numbers, resolved to entry addresses by the microcode ROM
  typedef enum logic [RoutineBits-1:0] {
    RtToMontP       = 6'd0,
    RtFromMontP     = 6'd1,
    RtToMontN       = 6'd2,
    RtFromMontN     = 6'd3,
    RtMulP          = 6'd4,
    RtMulN          = 6'd5,
    RtMove          = 6'd6,
    RtPointAdd      = 6'd7,
    RtPointDbl      = 6'd8,
    RtInvP          = 6'd9,
    RtInvN          = 6'd10,
    RtVerifyScalars = 6'd11,
    RtJointMul      = 6'd12,
    RtOnCurveP      = 6'd13,
    RtCompareX      = 6'd14,
    RtLadderPrime   = 6'd15,
    RtLadderBinary  = 6'd16,
    RtYRecovery     = 6'd17,
    RtOnCurveB      = 6'd18,
    RtOnCurveE      = 6'd19,
    RtLadderEdwards = 6'd20,
    RtPointAddE     = 6'd21,
    RtPointDblE     = 6'd22,
    RtJointMulE     = 6'd23,
    RtCompareE      = 6'd24,
    RtSignR         = 6'd25,
    RtSignS         = 6'd26,
    RtAffineP       = 6'd27,
    RtJointPrepB    = 6'd32,
    RtJointMulB     = 6'd33,
    RtCompareXB     = 6'd34,
    RtIdentityE     = 6'd35,
    RtEulerE        = 6'd36,
    RtCompareXA     = 6'd48,
    RtSelfTest      = 6'd63
  } seq_routine_e;

  typedef struct packed {
    seq_routine_e            routine;
    logic                    secret;
    loop_count_t             bound;
    logic [CallFlagBits-1:0] flags;
  } seq_call_t;

  // Scalar register access, answered one cycle after the request. ExponentHalfP reads the
  // windows of (p - 3) / 2 for Euler's criterion.
  typedef enum logic [2:0] {
    ScalarBit     = 3'd0,
    ScalarLadder  = 3'd1,
    PublicPair    = 3'd2,
    ExponentP     = 3'd3,
    ExponentN     = 3'd4,
    ExponentHalfP = 3'd5
  } scalar_mode_e;

  typedef struct packed {
    scalar_mode_e mode;
    loop_count_t  index;
  } scalar_req_t;

  typedef struct packed {
    logic                  share0;
    logic                  share1;
    logic [WindowBits-1:0] public_bits;
  } scalar_rsp_t;

  // Curve ROM items, one element each, word 0 least significant
  typedef enum logic [4:0] {
    CurveItemP        = 5'd0,
    CurveItemN        = 5'd1,
    CurveItemA        = 5'd2,
    CurveItemB        = 5'd3,
    CurveItemGx       = 5'd4,
    CurveItemGy       = 5'd5,
    CurveItemCofactor = 5'd6,
    CurveItemOneP     = 5'd7,
    CurveItemR2P      = 5'd8,
    CurveItemR2N      = 5'd9,
    CurveItemAMont    = 5'd10,
    CurveItemBMont    = 5'd11,
    CurveItemB3Mont   = 5'd12,
    CurveItemGxMont   = 5'd13,
    CurveItemGyMont   = 5'd14,
    CurveItemPInv     = 5'd15,
    CurveItemNInv     = 5'd16,
    CurveItemOneN     = 5'd17
  } curve_item_e;

  // Host register access, between the AXI4-Lite front end and the register block
  typedef struct packed {
    logic                     write;
    logic [RegAddrBits-1:0]   addr;
    logic [RegDataBits-1:0]   data;
    logic [RegDataBits/8-1:0] strb;
  } host_reg_req_t;

  typedef struct packed {
    logic [RegDataBits-1:0] data;
    logic                   error;
  } host_reg_rsp_t;

  // Ring registers, between ipk_host and ipk_sched
  localparam int unsigned RingIndexBits = 12;
  localparam int unsigned RingSizeBits = 4;
  localparam int unsigned RingPriorityBits = 2;
  localparam int unsigned RingWeightBits = 4;
  localparam int unsigned ErrCauseBits = 4;

  typedef logic [RingIndexBits-1:0] ring_index_t;

  typedef struct packed {
    axi_addr_t                   ring_base;
    axi_addr_t                   cq_base;
    logic [RingSizeBits-1:0]     size;
    context_id_t                 context_id;
    logic [RingPriorityBits-1:0] ring_priority;
    logic [RingWeightBits-1:0]   weight;
    logic                        enable;
    ring_index_t                 tail;
    ring_index_t                 cq_head;
  } ring_cfg_t;

  typedef struct packed {
    ring_index_t             head;
    ring_index_t             cq_tail;
    logic                    busy;
    logic                    aborting;
    logic                    resetting;
    logic                    error;
    logic [ErrCauseBits-1:0] err_cause;
  } ring_state_t;

  // Error capture event, one a cycle
  typedef struct packed {
    status_e     status;
    ring_id_t    ring;
    logic        ring_error;
    ring_index_t index;
    axi_addr_t   addr;
  } err_capture_t;

  // Staging RAM and dispatch, between ipk_sched and each core
  localparam int unsigned StageBankWords = IpkCfg.staging_words / 2;
  localparam int unsigned StageAddrBits = $clog2(StageBankWords);
  localparam int unsigned ResultWordBits = 5;

  typedef logic [StageAddrBits-1:0] stage_addr_t;
  typedef logic [ResultWordBits-1:0] result_words_t;

  // Fixed bank layout, word addresses inside one bank
  localparam stage_addr_t StageJobAddr = 0;
  localparam stage_addr_t StageSizeAddr = 1;
  localparam stage_addr_t StageCurveAddr = 4;
  localparam stage_addr_t StageOperandAddr = 60;
  localparam stage_addr_t StageResultAddr = 105;
  localparam int unsigned StageCurveWords = 56;
  localparam int unsigned StageOperandWords = 45;
  localparam int unsigned StageResultWords = 18;

  typedef struct packed {
    logic [15:0] digest_bits;
    logic [11:0] spare_hi;
    context_id_t context_id;
    logic [2:0]  spare_lo;
    key_slot_t   slot;
    logic [7:0]  flags;
    curve_id_e   curve;
    job_op_e     op;
  } stage_job_word_t;

  typedef struct packed {
    logic [43:0] spare;
    word_count_t digest_words;
    word_count_t words_n;
    word_count_t words_p;
    logic [7:0]  key_generation;
  } stage_size_word_t;

  typedef struct packed {
    logic        bank;
    stage_addr_t addr;
    word_t       data;
  } stage_wr_t;

  typedef struct packed {
    logic        bank;
    stage_addr_t addr;
  } stage_rd_req_t;

  typedef struct packed {word_t data;} stage_rd_data_t;

  typedef struct packed {logic bank;} dispatch_cmd_t;

  typedef struct packed {
    logic    bank;
    status_e status;
  } dispatch_kill_t;

  typedef struct packed {
    logic          bank;
    status_e       status;
    result_words_t result_words;
  } core_done_t;

  // Scalar register of a core, two banks of 2^LoopBits bits
  localparam int unsigned ScalarBits = 2 ** LoopBits;
  localparam int unsigned ScalarChunks = ScalarBits / ChunkBits;
  localparam int unsigned ScalarChunkBits = $clog2(ScalarChunks);

  // Operand copy from a staging bank into the register file, inside ipk_proto
  typedef struct packed {
    stage_addr_t  src;
    word_count_t  words;
    word_count_t  in_words;
    logic [6:0]   top_bits;
    word_count_t  word_shift;
    logic [5:0]   bit_shift;
    logic         compare;
    logic         power;
    degree_t      degree;
    stage_addr_t  modulus;
    rf_addr_t     dst;
    chunk_index_t clear_chunk;
    logic [1:0]   clear_count;
  } copy_cmd_t;

  // Job steps of ipk_proto, one table per operation
  typedef enum logic [3:0] {
    StepKindCopy,
    StepKindOne,
    StepKindFail,
    StepKindCall,
    StepKindMove,
    StepKindScalar,
    StepKindZero,
    StepKindEnd,
    StepKindSecret,
    StepKindRandom,
    StepKindStore,
    StepKindKeyWrite,
    StepKindKeyCommit,
    StepKindKeyRead,
    StepKindCofactor,
    StepKindBlind
  } step_kind_e;

  // Operands name a place in the operand area or, for stores, in the result area
  typedef enum logic [4:0] {
    StepOperandDigest,
    StepOperandR,
    StepOperandS,
    StepOperandQx,
    StepOperandQy,
    StepOperandN,
    StepOperandPointX,
    StepOperandPointY,
    StepOperandScalarFirst,
    StepOperandScalarAfterPoint,
    StepOperandResultX,
    StepOperandResultY,
    StepOperandCofactor,
    StepOperandResultS,
    StepOperandGx,
    StepOperandGy,
    StepOperandEdwardsS,
    StepOperandEdwardsRx,
    StepOperandEdwardsRy,
    StepOperandEdwardsAx,
    StepOperandEdwardsAy
  } step_operand_e;

  typedef enum logic [3:0] {
    StepFlagNone,
    StepFlagPoint,
    StepFlagSignature,
    StepFlagOrder,
    StepFlagScalar,
    StepFlagLambda,
    StepFlagRedraw,
    StepFlagUnmasked,
    StepFlagSignatureBelow,
    StepFlagClear
  } step_flag_e;

  typedef enum logic [2:0] {
    StepBoundNone,
    StepBoundWindowsP,
    StepBoundWindowsN,
    StepBoundBitsN,
    StepBoundCompare,
    StepBoundSlots,
    StepBoundCofactor
  } step_bound_e;

  // Core checks, armed by ipk_proto around a routine call
  // The pair predicates take exactly two compares: the identity is X zero in the first and
  // Y = Z in the second
  typedef enum logic [3:0] {
    CheckEqual       = 4'd0,
    CheckLess        = 4'd1,
    CheckRange       = 4'd2,
    CheckZero        = 4'd3,
    CheckNonzero     = 4'd4,
    CheckCompare     = 4'd5,
    CheckEqualPair   = 4'd6,
    CheckIdentity    = 4'd7,
    CheckNotIdentity = 4'd8
  } check_pred_e;

  typedef struct packed {
    check_pred_e pred;
    logic        any;
    status_e     fail_status;
  } check_req_t;

  typedef struct packed {
    step_kind_e    kind;
    step_operand_e operand;
    step_flag_e    flag;
    seq_routine_e  routine;
    step_bound_e   bound;
    logic          checked;
    check_req_t    check;
    rf_addr_t      src;
    rf_addr_t      dst;
    logic          order;
    logic          bank;
    status_e       status;
  } step_t;

  // Scheduler job record, one per staging bank and one for a job that fails before staging.
  // The usage bits are {ecdh, sign} as in the descriptor.
  typedef struct packed {
    ring_id_t    ring;
    ring_index_t index;
    logic [31:0] tag;
    context_id_t context_id;
    job_op_e     op;
    curve_id_e   curve;
    logic        uses_slot;
    logic        writer;
    logic        reserved;
    key_slot_t   slot;
    logic [1:0]  usage;
    axi_addr_t   result_addr;
    status_e     status;
    axi_addr_t   err_addr;
    word_count_t words_p;
    word_count_t words_n;
    word_count_t digest_words;
  } sched_job_t;

endpackage
