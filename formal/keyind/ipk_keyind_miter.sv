// Two core copies under the same public inputs, each with its own secrets. The control
// trace of copy a must equal that of copy b in every cycle after reset.
module ipk_keyind_miter
  import ipk_pkg::*;
  import ipk_proto_pkg::*;
  import ipk_keyind_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Public
    input logic           stage_wr_valid_i,
    input logic           stage_wr_bank_i,
    input stage_addr_t    stage_wr_addr_i,
    input logic           stage_rd_valid_i,
    input stage_rd_req_t  stage_rd_i,
    input logic           dispatch_valid_i,
    input dispatch_cmd_t  dispatch_i,
    input logic           kill_valid_i,
    input dispatch_kill_t kill_i,
    input logic           done_ready_i,
    input logic           release_valid_i,
    input logic           release_bank_i,
    input logic           key_req_ready_i,
    input logic           key_rsp_valid_i,
    input logic           key_denied_i,
    input logic           key_stale_i,
    input logic           rng_valid_i,
    input logic           entropy_fail_i,

    // Secret, one set a copy
    input word_t stage_data_a_i,
    input word_t stage_data_b_i,
    input word_t key_data_a_i,
    input word_t key_data_b_i,
    input word_t rng_data_a_i,
    input word_t rng_data_b_i,

    output control_t control_a_o,
    output control_t control_b_o
);

  // Codes of the set-up sequencer's state, its constant engine's operation and the scalar
  // register's phase (setup_state_e, derive_op_e and phase_e in their modules)
  localparam logic [2:0] SetupIdle = 3'd0;
  localparam logic [2:0] DeriveModulus = 3'd0;
  localparam logic [2:0] DeriveAdd = 3'd2;
  localparam logic [2:0] DeriveDouble = 3'd3;
  localparam logic [2:0] DeriveEmit = 3'd4;
  localparam logic [2:0] DeriveMatch = 3'd5;
  localparam logic [2:0] PhaseDrawT = 3'd1;
  localparam logic [2:0] PhaseTimesH = 3'd2;
  localparam logic [2:0] PhaseTimesT = 3'd3;
  localparam logic [2:0] PhaseDrawMask = 3'd4;

  control_t control[2];
  stage_wr_t stage_wr[2];
  key_rsp_t key_rsp[2];
  rng_rsp_t rng[2];

  // Own staged words, key words and random words in each copy
  always_comb begin
    stage_wr[0] = '{bank: stage_wr_bank_i, addr: stage_wr_addr_i, data: stage_data_a_i};
    stage_wr[1] = '{bank: stage_wr_bank_i, addr: stage_wr_addr_i, data: stage_data_b_i};
    key_rsp[0] = '{data: key_data_a_i, denied: key_denied_i, stale: key_stale_i};
    key_rsp[1] = '{data: key_data_b_i, denied: key_denied_i, stale: key_stale_i};
    rng[0] = '{data: rng_data_a_i};
    rng[1] = '{data: rng_data_b_i};
  end

  for (genvar c = 0; c < 2; c++) begin : g_copy
    ipk_keyind_core u_core (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .stage_wr_valid_i(stage_wr_valid_i),
        .stage_wr_i      (stage_wr[c]),
        .stage_rd_valid_i(stage_rd_valid_i),
        .stage_rd_i      (stage_rd_i),
        .dispatch_valid_i(dispatch_valid_i),
        .dispatch_i      (dispatch_i),
        .kill_valid_i    (kill_valid_i),
        .kill_i          (kill_i),
        .done_ready_i    (done_ready_i),
        .release_valid_i (release_valid_i),
        .release_bank_i  (release_bank_i),
        .key_req_ready_i (key_req_ready_i),
        .key_rsp_valid_i (key_rsp_valid_i),
        .key_rsp_i       (key_rsp[c]),
        .rng_valid_i     (rng_valid_i),
        .rng_i           (rng[c]),
        .entropy_fail_i  (entropy_fail_i),
        .control_o       (control[c])
    );
  end

  assign control_a_o = control[0];
  assign control_b_o = control[1];

  `define KEYIND_A g_copy[0].u_core.u_core
  `define KEYIND_B g_copy[1].u_core.u_core

`ifdef FORMAL
  // Environment: every job is a secret operation on a loaded two-word curve
  logic reset_done_q = 1'b0;
  stage_job_word_t job_word;
  stage_size_word_t size_word;
  logic job_word_in;
  logic size_word_in;

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  assign job_word = stage_job_word_t'(`KEYIND_A.u_proto.ram_rdata);
  assign size_word = stage_size_word_t'(`KEYIND_A.u_proto.ram_rdata);
  assign job_word_in = `KEYIND_A.u_proto.ctrl_q.state == StHeader
      && `KEYIND_A.u_proto.ctrl_q.count == count_t'(1);
  assign size_word_in = `KEYIND_A.u_proto.ctrl_q.state == StHeader
      && `KEYIND_A.u_proto.ctrl_q.count == count_t'(2);

  always_comb begin
    assume (rst_ni == reset_done_q);
    assume (!job_word_in || (job_word.curve == CurveLoaded
        && job_word.op inside {OpPointMul, OpEcdh, OpKeyGen, OpKeyLoad, OpEcdsaSign}));
    assume (!size_word_in || (size_word.words_p == 4'd2 && size_word.words_n == 4'd2));
  end

  // Public values. The staging RAM's read data is cut in each copy. The words that the
  // controller reads in its header steps (job word, size word, curve header), the set-up and
  // its constant engine read (curve table) and the random fill reads (moduli of a draw) are
  // public, so they are the same in both copies. The data answers the read of the cycle
  // before, which these engines only make while they run. An operand copy reads secrets.
  logic public_read;
  logic cofactor_scalar_read;

  assign public_read = `KEYIND_A.u_proto.ctrl_q.state == StHeader
      || `KEYIND_A.u_proto.u_setup.setup_q.state != SetupIdle
      || `KEYIND_A.u_proto.u_setup.u_derive.derive_q.running
      || `KEYIND_A.u_proto.u_random.state_q.reading;

  // On an Edwards curve h is also loaded as a public scalar, for the ladder that clears the
  // cofactor of the input point, and its bit length becomes that ladder's bound
  assign cofactor_scalar_read = `KEYIND_A.u_proto.stream_data
      && `KEYIND_A.u_proto.step.kind == StepKindScalar
      && `KEYIND_A.u_proto.step.operand == StepOperandCofactor;

  always_comb begin
    assume (!public_read || `KEYIND_A.u_proto.ram_rdata == `KEYIND_B.u_proto.ram_rdata);
    assume (!(`KEYIND_A.u_proto.scalar_load && `KEYIND_A.u_proto.u_scalar.load_cofactor_i)
        || `KEYIND_A.host_rd_data == `KEYIND_B.host_rd_data);
    assume (!cofactor_scalar_read || `KEYIND_A.host_rd_data == `KEYIND_B.host_rd_data);
  end

  // The set-up's constant engine (ipk_proto_derive) works only on curve table words, which are
  // public, and its value and modulus registers have no reset. We let a value or modulus word
  // be the same in both copies when the engine works on it, instead of comparing the registers.
  logic derive_value_read;
  logic derive_modulus_read;

  assign derive_value_read = `KEYIND_A.u_proto.u_setup.u_derive.word_valid
      && `KEYIND_A.u_proto.u_setup.u_derive.step.op inside {DeriveAdd, DeriveDouble, DeriveEmit,
                                                             DeriveMatch};
  assign derive_modulus_read = `KEYIND_A.u_proto.u_setup.u_derive.word_valid
      && `KEYIND_A.u_proto.u_setup.u_derive.step.op != DeriveModulus;

  always_comb begin
    assume (!derive_value_read || `KEYIND_A.u_proto.u_setup.u_derive.value_word
        == `KEYIND_B.u_proto.u_setup.u_derive.value_word);
    assume (!derive_modulus_read || `KEYIND_A.u_proto.u_setup.u_derive.modulus_word
        == `KEYIND_B.u_proto.u_setup.u_derive.modulus_word);
  end

  // Verdicts on secret values that the job's status or its redraw makes public: the range
  // checks of a staged operand and of a secret load's scalar, the acceptance of a random
  // candidate, the zero test of a value, and the verdict of the check unit. The scalar's
  // verdict is taken in the cycle that the controller reads it, at the end of the load.
  logic scalar_verdict_read;

  assign scalar_verdict_read = `KEYIND_A.u_proto.ctrl_q.state == StBlind
      && `KEYIND_A.u_proto.step.kind == StepKindSecret
      && `KEYIND_A.u_proto.ctrl_q.count == count_t'(2) && !`KEYIND_A.u_proto.scalar_blind_busy;

  always_comb begin
    assume (!`KEYIND_A.u_proto.copy_done
        || (`KEYIND_A.u_proto.copy_less == `KEYIND_B.u_proto.copy_less
            && `KEYIND_A.u_proto.copy_nonzero == `KEYIND_B.u_proto.copy_nonzero));
    assume (!scalar_verdict_read
        || `KEYIND_A.u_proto.scalar_invalid == `KEYIND_B.u_proto.scalar_invalid);
    assume (!(`KEYIND_A.u_proto.u_random.take && `KEYIND_A.u_proto.u_random.last_word)
        || `KEYIND_A.u_proto.u_random.accept == `KEYIND_B.u_proto.u_random.accept);
    assume (!(`KEYIND_A.u_proto.ctrl_q.state == StStream && `KEYIND_A.u_proto.step.kind == StepKindZero)
        || `KEYIND_A.u_proto.chunk_zero == `KEYIND_B.u_proto.chunk_zero);
    assume (`KEYIND_A.chk_error == `KEYIND_B.chk_error);
    assume (`KEYIND_A.chk_status == `KEYIND_B.chk_status);
  end

`ifdef KEYIND_REACH
  // Reach: a secret job gets past its header and seed and starts the curve set-up
  cover property (@(posedge clk_i) rst_ni && `KEYIND_A.u_proto.ctrl_q.state == StSetup
                  && `KEYIND_A.u_proto.ctrl_q.secret);
  // The same on a loaded twisted Edwards table (FIELD 2)
  cover property (@(posedge clk_i) rst_ni && `KEYIND_A.u_proto.ctrl_q.state == StSetup
                  && `KEYIND_A.u_proto.ctrl_q.secret && `KEYIND_A.u_proto.curve_edwards);
`endif
`endif

  // Key independence
  assert property (@(posedge clk_i) !rst_ni || control_a_o == control_b_o);

  // Inductive strengthening. Every control flop of copy a equals its twin in copy b, a payload
  // flop while its valid is set. Data flops are left out.
  `define KEYIND_TWIN(path) \
  assert property (@(posedge clk_i) !rst_ni || `KEYIND_A.path == `KEYIND_B.path);
  `define KEYIND_TWIN_IF(valid, path) \
  assert property (@(posedge clk_i) !rst_ni || !(valid) || `KEYIND_A.path == `KEYIND_B.path);

  // A running job past its job word is a secret operation, so its calls are secret. A job
  // aborted at its job word goes to StFinish with the flag clear.
  assert property (@(posedge clk_i) !rst_ni
                   || `KEYIND_A.u_proto.ctrl_q.state inside {StIdle, StFinish, StDone}
                   || (`KEYIND_A.u_proto.ctrl_q.state == StHeader
                       && `KEYIND_A.u_proto.ctrl_q.count <= count_t'(1))
                   || `KEYIND_A.u_proto.ctrl_q.secret);
  // The blinding preparation runs only in the controller's blinding step, so no chunk is loaded
  // while share 0 holds h n
  assert property (@(posedge clk_i) !rst_ni || !(`KEYIND_A.u_proto.u_scalar.ctrl_q.phase inside
                   {PhaseDrawT, PhaseTimesH, PhaseTimesT, PhaseDrawMask})
                   || `KEYIND_A.u_proto.ctrl_q.state inside {StBlind, StFinish});

  // A job past its size word works at two-word fields
  assert property (@(posedge clk_i) !rst_ni
                   || `KEYIND_A.u_proto.ctrl_q.state inside {StIdle, StFinish, StDone}
                   || (`KEYIND_A.u_proto.ctrl_q.state == StHeader
                       && `KEYIND_A.u_proto.ctrl_q.count <= count_t'(2))
                   || (`KEYIND_A.u_proto.ctrl_q.words_p == 4'd2
                       && `KEYIND_A.u_proto.ctrl_q.words_n == 4'd2));

  // StSecret always runs a secret step, whose load is a secret one
  assert property (@(posedge clk_i) !rst_ni || `KEYIND_A.u_proto.ctrl_q.state != StSecret
                   || `KEYIND_A.u_proto.step.kind == StepKindSecret);
  assert property (@(posedge clk_i) !rst_ni || !`KEYIND_A.u_proto.ctrl_q.secret
                   || `KEYIND_A.u_proto.ctrl_q.op inside {OpPointMul, OpEcdh, OpKeyGen, OpKeyLoad,
                                                         OpEcdsaSign});

  // job controller
  `KEYIND_TWIN(u_proto.ctrl_q)
  `KEYIND_TWIN(u_proto.ctrl_parity_q)
  `KEYIND_TWIN(u_proto.u_stage.bank_q)
  `KEYIND_TWIN(u_proto.u_stage.bank_parity_q)
  `KEYIND_TWIN(u_proto.u_stage.read_grant_q)
  `KEYIND_TWIN(u_proto.u_copy.cmd_q)
  `KEYIND_TWIN(u_proto.u_copy.masked_q)
  `KEYIND_TWIN(u_proto.u_copy.busy_q)
  `KEYIND_TWIN(u_proto.u_copy.done_q)
  `KEYIND_TWIN(u_proto.u_copy.slot_q)
  `KEYIND_TWIN(u_proto.u_copy.control_parity_q)
  `KEYIND_TWIN(u_proto.u_setup.setup_q)
  `KEYIND_TWIN(u_proto.u_setup.setup_parity_q)
  `KEYIND_TWIN(u_proto.u_setup.derive_mode_q)
  `KEYIND_TWIN(u_proto.u_setup.derive_mode_error_q)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.running)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.done)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.invalid)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.a_minus_3)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.compare_bound)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.pc)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.repeats)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.cycle)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.sign)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.carry)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.nonzero)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.all_ones)
  `KEYIND_TWIN(u_proto.u_setup.u_derive.derive_q.same)

  // The constant engine's shift bit takes the top bit of every value word it passes, also in a
  // load, where the value register still holds an older or uninitialized value. Only a doubling
  // reads the bit back, from its second word on, so it is compared only there, and the parity
  // with the bit taken out.
  logic derive_shift_read;

  assign derive_shift_read = `KEYIND_A.u_proto.u_setup.u_derive.derive_q.running
      && `KEYIND_A.u_proto.u_setup.u_derive.step.op == DeriveDouble
      && `KEYIND_A.u_proto.u_setup.u_derive.derive_q.cycle != '0;

  `KEYIND_TWIN_IF(derive_shift_read, u_proto.u_setup.u_derive.derive_q.shift)
  assert property (@(posedge clk_i) !rst_ni || (`KEYIND_A.u_proto.u_setup.u_derive.derive_parity_q
                   ^ `KEYIND_A.u_proto.u_setup.u_derive.derive_q.shift)
                   == (`KEYIND_B.u_proto.u_setup.u_derive.derive_parity_q
                   ^ `KEYIND_B.u_proto.u_setup.u_derive.derive_q.shift));
  `KEYIND_TWIN(u_proto.u_random.done_q)
  `KEYIND_TWIN(u_proto.u_path.key_mask_arrives_q)

  // The random fill keeps the running compare of a candidate, which is secret, in the two low
  // bits of its control word (less, nonzero), so the word is compared without them and its
  // parity with them taken out
  assert property (@(posedge clk_i) !rst_ni || (`KEYIND_A.u_proto.u_random.state_q >> 2)
                   == (`KEYIND_B.u_proto.u_random.state_q >> 2));
  assert property (@(posedge clk_i) !rst_ni || (`KEYIND_A.u_proto.u_random.parity_q
                   ^ `KEYIND_A.u_proto.u_random.state_q.less ^ `KEYIND_A.u_proto.u_random.state_q.nonzero)
                   == (`KEYIND_B.u_proto.u_random.parity_q
                   ^ `KEYIND_B.u_proto.u_random.state_q.less ^ `KEYIND_B.u_proto.u_random.state_q.nonzero));

  // sequencer, units and scalar register
  // From the start of a preparation to the end of t h n, share 0 holds h n, which is public
  logic share0_public;
  logic carry_public;

  assign share0_public = `KEYIND_A.u_proto.u_scalar.ctrl_q.phase inside {PhaseDrawT, PhaseTimesH, PhaseTimesT};
  assign carry_public = `KEYIND_A.u_proto.u_scalar.ctrl_q.phase == PhaseTimesH
      && `KEYIND_A.u_proto.u_scalar.ctrl_q.word != '0;

  // A running call is a secret one, so no zero flag can steer a branch
  assert property (@(posedge clk_i) !rst_ni || !`KEYIND_A.u_seq.call_q.state
                   || `KEYIND_A.u_seq.call_q.secret);

  // Only a MUL takes a window operand (scripts/ucasm refuses any other), so the public
  // bits of a pair scalar, which are secret in a secret call, reach no other address
  assert property (@(posedge clk_i) !rst_ni || !(`KEYIND_A.u_seq.is_unit && `KEYIND_A.u_seq.ui.window)
                   || `KEYIND_A.u_seq.ui.opcode == ipk_seq_pkg::OpcMul);

  // The operand stage keeps the b address of a beat that reads no b operand, and no unit
  // sees it
  ipk_seq_pkg::beat_t stage_a;
  ipk_seq_pkg::beat_t stage_b;

  always_comb begin
    stage_a = `KEYIND_A.u_seq.u_operand.o_q;
    stage_b = `KEYIND_B.u_seq.u_operand.o_q;
    if (!stage_a.read_b) begin
      stage_a.b = '0;
      stage_b.b = '0;
    end
  end

  assert property (@(posedge clk_i) !rst_ni || stage_a == stage_b);

  // sequencer
  `KEYIND_TWIN(u_seq.call_q)
  `KEYIND_TWIN(u_seq.call_parity_q)
  `KEYIND_TWIN(u_seq.pc_q)
  `KEYIND_TWIN(u_seq.pc_parity_q)
  `KEYIND_TWIN(u_seq.counter_q[0])
  `KEYIND_TWIN(u_seq.counter_q[1])
  `KEYIND_TWIN(u_seq.counter_q[2])
  `KEYIND_TWIN(u_seq.counter_q[3])
  `KEYIND_TWIN(u_seq.counter_parity_q)
  `KEYIND_TWIN(u_seq.stack_q[0])
  `KEYIND_TWIN(u_seq.stack_q[1])
  `KEYIND_TWIN(u_seq.stack_q[2])
  `KEYIND_TWIN(u_seq.stack_q[3])
  `KEYIND_TWIN(u_seq.stack_parity_q)
  `KEYIND_TWIN(u_seq.stack_ptr_q)
  `KEYIND_TWIN(u_seq.stack_ptr_parity_q)
  `KEYIND_TWIN(u_seq.ir_valid_q)
  `KEYIND_TWIN(u_seq.ir_q)
  `KEYIND_TWIN(u_seq.beat_q)
  `KEYIND_TWIN(u_seq.scalar_settling_q)
  `KEYIND_TWIN(u_seq.busy_q)
  `KEYIND_TWIN(u_seq.fault_q)
  `KEYIND_TWIN(u_seq.done_q)
  `KEYIND_TWIN(u_seq.u_operand.o_valid_q)
  `KEYIND_TWIN(u_seq.u_operand.compare_wait_q)
  `KEYIND_TWIN(u_seq.u_operand.zero_parity_error_o)

  // multiplier
  `KEYIND_TWIN(u_mul.running)
  `KEYIND_TWIN(u_mul.receiving)
  `KEYIND_TWIN(u_mul.receive_context)
  `KEYIND_TWIN(u_mul.older)
  `KEYIND_TWIN(u_mul.first_valid[0])
  `KEYIND_TWIN(u_mul.first_valid[1])
  `KEYIND_TWIN(u_mul.first_valid[2])
  `KEYIND_TWIN(u_mul.first_context[0])
  `KEYIND_TWIN(u_mul.first_context[1])
  `KEYIND_TWIN(u_mul.first_context[2])
  `KEYIND_TWIN(u_mul.drain_valid)
  `KEYIND_TWIN_IF(`KEYIND_A.u_mul.drain_valid, u_mul.drain_tag)
  `KEYIND_TWIN(u_mul.u_setup.busy)
  `KEYIND_TWIN(u_mul.u_setup.mode)
  `KEYIND_TWIN(u_mul.u_setup.step)
  `KEYIND_TWIN(u_mul.u_setup.table_wait)
  `KEYIND_TWIN(u_mul.u_setup.table_digits)
  `KEYIND_TWIN(u_mul.u_setup.table_chunks)
  for (genvar x = 0; x < 2; x++) begin : g_context_twin
    `KEYIND_TWIN(u_mul.g_context[x].u_ctx.state)
    `KEYIND_TWIN(u_mul.g_context[x].u_ctx.beats)
    `KEYIND_TWIN(u_mul.g_context[x].u_ctx.digit)
    `KEYIND_TWIN(u_mul.g_context[x].u_ctx.chunk)
    `KEYIND_TWIN(u_mul.g_context[x].u_ctx.draining)
    `KEYIND_TWIN(u_mul.g_context[x].u_ctx.first_ready)
    `KEYIND_TWIN(u_mul.g_context[x].u_ctx.lead)
    `KEYIND_TWIN_IF(!`KEYIND_A.u_mul.g_context[x].u_ctx.idle_o, u_mul.g_context[x].u_ctx.product)
  end
  `KEYIND_TWIN(u_mul.u_out.slot_valid[0])
  `KEYIND_TWIN(u_mul.u_out.slot_valid[1])

  // The result slots are memories, which the formal front end reads only in an assignment
  ipk_mul_pkg::product_t slot_product_a[2];
  ipk_mul_pkg::product_t slot_product_b[2];

  for (genvar x = 0; x < 2; x++) begin : g_slot_twin
    assign slot_product_a[x] = `KEYIND_A.u_mul.u_out.slot_product[x];
    assign slot_product_b[x] = `KEYIND_B.u_mul.u_out.slot_product[x];
    assert property (@(posedge clk_i) !rst_ni || !(`KEYIND_A.u_mul.u_out.slot_valid[x]
                     || (`KEYIND_A.u_mul.u_out.active && `KEYIND_A.u_mul.u_out.active_slot == x))
                     || slot_product_a[x] == slot_product_b[x]);
  end

  `KEYIND_TWIN(u_mul.u_row.stage1_valid)
  `KEYIND_TWIN(u_mul.u_row.stage2_valid)
  `KEYIND_TWIN(u_mul.u_row.stage3_valid)
  `KEYIND_TWIN_IF(`KEYIND_A.u_mul.u_row.stage1_valid, u_mul.u_row.stage1_tag)
  `KEYIND_TWIN_IF(`KEYIND_A.u_mul.u_row.stage2_valid, u_mul.u_row.stage2_tag)
  `KEYIND_TWIN_IF(`KEYIND_A.u_mul.u_row.stage3_valid, u_mul.u_row.stage3_tag)
  `KEYIND_TWIN(u_mul.u_out.active)
  `KEYIND_TWIN(u_mul.u_out.active_slot)
  `KEYIND_TWIN(u_mul.u_out.beat)

  // ALU
  `KEYIND_TWIN(u_alu.in_chunk)
  `KEYIND_TWIN(u_alu.out_remaining)
  `KEYIND_TWIN(u_alu.out_chunk)
  `KEYIND_TWIN(u_alu.out_chunks)
  `KEYIND_TWIN(u_alu.out_second)
  `KEYIND_TWIN(u_alu.out_square)
  `KEYIND_TWIN(u_alu.out_dst)
  `KEYIND_TWIN(u_alu.out_dst2)
  `KEYIND_TWIN(u_alu.flags_valid_o)
  `KEYIND_TWIN(u_alu.u_setup.mode)
  `KEYIND_TWIN(u_alu.u_setup.decoding)
  `KEYIND_TWIN(u_alu.u_setup.configured_o)
  `KEYIND_TWIN(u_alu.u_setup.chunks_p_o)
  `KEYIND_TWIN(u_alu.u_setup.chunks_n_o)
  `KEYIND_TWIN(u_alu.u_setup.chunks_min_o)
  `KEYIND_TWIN(u_chk.mode_q)

  // scalar register
  `KEYIND_TWIN(u_proto.u_scalar.ctrl_q)
  `KEYIND_TWIN(u_proto.u_scalar.parity_q)
  `KEYIND_TWIN(u_proto.u_scalar.exponent_p_q)
  `KEYIND_TWIN(u_proto.u_scalar.exponent_n_q)
  `KEYIND_TWIN(u_proto.u_scalar.exponent_p_parity_q)
  `KEYIND_TWIN(u_proto.u_scalar.exponent_n_parity_q)
  `KEYIND_TWIN(u_proto.u_scalar.borrow_p_q)
  `KEYIND_TWIN(u_proto.u_scalar.borrow_n_q)
  `KEYIND_TWIN(u_proto.u_scalar.stage_p_q)
  `KEYIND_TWIN(u_proto.u_scalar.stage_n_q)
  `KEYIND_TWIN(u_proto.u_scalar.stage_index_q)
  `KEYIND_TWIN(u_proto.u_scalar.stage_word_q)
  `KEYIND_TWIN(u_proto.u_scalar.order_carry_q)
  `KEYIND_TWIN(u_proto.u_scalar.product_bits_q)
  `KEYIND_TWIN(u_proto.u_scalar.cofactor_q)
  `KEYIND_TWIN_IF(share0_public, u_proto.u_scalar.share0_q)
  `KEYIND_TWIN_IF(carry_public, u_proto.u_scalar.shift_q)
  `KEYIND_TWIN_IF(carry_public, u_proto.u_scalar.carry_q)

  `undef KEYIND_TWIN_IF
  `undef KEYIND_TWIN
  `undef KEYIND_B
  `undef KEYIND_A

endmodule
