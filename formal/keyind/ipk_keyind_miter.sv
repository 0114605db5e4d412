// Two core copies under the same public inputs, each with its own secrets. The control
// trace of copy a must equal that of copy b in every cycle after reset.
module ipk_keyind_miter
  import ipk_pkg::*;
  import ipk_keyind_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Public
    input logic                       cfg_valid_i,
    input cfg_wr_t                    cfg_i,
    input logic                       call_valid_i,
    input seq_call_t                  call_i,
    input logic                       seq_abort_i,
    input logic                       host_rd_valid_i,
    input rf_rd_req_t                 host_rd_i,
    input logic                       host_wr_valid_i,
    input rf_wr_t                     host_wr_i,
    input logic                       chk_clear_i,
    input logic                       check_valid_i,
    input check_req_t                 check_i,
    input logic                       check_close_i,
    input logic                       fail_valid_i,
    input status_e                    fail_status_i,
    input logic                       proto_parity_error_i,
    input logic                       zeroize_i,
    input logic                       mul_zeroize_i,
    input logic                       scalar_clear_i,
    input logic                       load_valid_i,
    input logic                       load_public_i,
    input logic                       load_bank_i,
    input logic                       load_cofactor_i,
    input logic [ScalarChunkBits-1:0] load_chunk_i,
    input chunk_t                     load_public_data_i,
    input logic                       blind_start_i,
    input logic                       rand_valid_i,

    // Secret, one set a copy
    input chunk_t   host_data_a_i,
    input chunk_t   host_data_b_i,
    input chunk_t   load_data_a_i,
    input chunk_t   load_data_b_i,
    input chunk_t   load_mask_a_i,
    input chunk_t   load_mask_b_i,
    input rng_rsp_t rand_a_i,
    input rng_rsp_t rand_b_i,

    output control_t control_a_o,
    output control_t control_b_o
);

  control_t control[2];
  rf_wr_t host_wr_a;
  rf_wr_t host_wr_b;
  chunk_t load_data_a;
  chunk_t load_data_b;

  // Own register write data in each copy
  always_comb begin
    host_wr_a = host_wr_i;
    host_wr_a.data = host_data_a_i;
    host_wr_b = host_wr_i;
    host_wr_b.data = host_data_b_i;
  end

  // A public chunk (cofactor or verification scalar) is the same in both copies
  assign load_data_a = load_public_i ? load_public_data_i : load_data_a_i;
  assign load_data_b = load_public_i ? load_public_data_i : load_data_b_i;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    ipk_keyind_core u_core (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .cfg_valid_i         (cfg_valid_i),
        .cfg_i               (cfg_i),
        .call_valid_i        (call_valid_i),
        .call_i              (call_i),
        .seq_abort_i         (seq_abort_i),
        .host_rd_valid_i     (host_rd_valid_i),
        .host_rd_i           (host_rd_i),
        .host_wr_valid_i     (host_wr_valid_i),
        .host_wr_i           (c == 0 ? host_wr_a : host_wr_b),
        .chk_clear_i         (chk_clear_i),
        .check_valid_i       (check_valid_i),
        .check_i             (check_i),
        .check_close_i       (check_close_i),
        .fail_valid_i        (fail_valid_i),
        .fail_status_i       (fail_status_i),
        .proto_parity_error_i(proto_parity_error_i),
        .zeroize_i           (zeroize_i),
        .mul_zeroize_i       (mul_zeroize_i),
        .scalar_clear_i      (scalar_clear_i),
        .load_valid_i        (load_valid_i),
        .load_public_i       (load_public_i),
        .load_bank_i         (load_bank_i),
        .load_cofactor_i     (load_cofactor_i),
        .load_chunk_i        (load_chunk_i),
        .load_data_i         (c == 0 ? load_data_a : load_data_b),
        .load_mask_i         (c == 0 ? load_mask_a_i : load_mask_b_i),
        .blind_start_i       (blind_start_i),
        .rand_valid_i        (rand_valid_i),
        .rand_i              (c == 0 ? rand_a_i : rand_b_i),
        .control_o           (control[c]),
        .chk_error_o         (),
        .chk_status_o        ()
    );
  end

  assign control_a_o = control[0];
  assign control_b_o = control[1];

`ifdef FORMAL
  // Environment of a secret job at two-word fields
  logic reset_done_q = 1'b0;
  logic mode_write;
  curve_mode_t mode_written;

  assign mode_write = cfg_valid_i && cfg_i.sel == CfgMode;
  assign mode_written = curve_mode_t'(cfg_i.data[$bits(curve_mode_t)-1:0]);

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == reset_done_q);
    assume (!mode_write || (mode_written.words_p == 4'd2 && mode_written.words_n == 4'd2));
    assume (!call_valid_i || call_i.secret);
  end

  // Port rules that ipk_proto keeps and ipk_proto_scalar asserts in simulation: a cofactor
  // load is a public load, and no chunk is loaded while the blinding runs
  always_comb begin
    assume (!load_cofactor_i || load_public_i);
    assume (!load_valid_i || !control_a_o.blind_busy);
  end

  // Reach: the first masked select of the binary ladder going to the ALU
  localparam int unsigned SelectCountBits = 3;

  seq_routine_e routine_q;
  logic [SelectCountBits-1:0] selects_q;
  logic select_issued;

  assign select_issued = control_a_o.running && control_a_o.alu_req_valid
      && control_a_o.alu_req_ready && control_a_o.alu_op == AluSelect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routine_q <= seq_routine_e'('0);
      selects_q <= '0;
    end else if (call_valid_i && control_a_o.call_ready) begin
      routine_q <= call_i.routine;
      selects_q <= '0;
    end else if (select_issued && selects_q != '1) begin
      selects_q <= selects_q + 1'b1;
    end
  end

  cover property (@(posedge clk_i) rst_ni && routine_q == RtLadderBinary && selects_q == 3'd1);

`ifdef KEYIND_FIXED_JOB
  // The reach check and the planted-leak run use one fixed job: a two-word binary curve is
  // set up right after reset, and the binary ladder is called while the multiplier's 64-cycle
  // set-up runs. These only remove behaviour, so a trace found here is a trace of the full
  // miter too.
  localparam int unsigned JobCycleBits = 7;

  logic [JobCycleBits-1:0] job_cycle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_cycle_q <= '0;
    end else if (job_cycle_q != '1) begin
      job_cycle_q <= job_cycle_q + 1'b1;
    end
  end

  always_comb begin
    assume (cfg_valid_i == (job_cycle_q <= 7'd1));
    assume (job_cycle_q != 7'd0 || (cfg_i.sel == CfgMode && mode_written.field_mode == FieldBinaryFast));
    assume (job_cycle_q != 7'd1 || cfg_i.sel == CfgStart);
    assume (call_valid_i == (job_cycle_q == 7'd2));
    assume (call_i.routine == RtLadderBinary);
    assume (!seq_abort_i && !zeroize_i && !mul_zeroize_i && !scalar_clear_i && !chk_clear_i);
    assume (!host_rd_valid_i && !host_wr_valid_i && !load_valid_i && !blind_start_i);
    assume (!check_valid_i && !check_close_i && !fail_valid_i && !proto_parity_error_i);
  end
`endif
`endif

  // Key independence
  assert property (@(posedge clk_i) !rst_ni || control_a_o == control_b_o);

  // Inductive strengthening. Every control flop of copy a equals its twin in copy b, a payload
  // flop while its valid is set. Data flops are left out: the zero flags, the scalar shares
  // outside the blinding preparation, the blinding words and the scalar response.
`define KEYIND_A g_copy[0].u_core
`define KEYIND_B g_copy[1].u_core
`define KEYIND_TWIN(path) \
  assert property (@(posedge clk_i) !rst_ni || `KEYIND_A.path == `KEYIND_B.path);
`define KEYIND_TWIN_IF(valid, path) \
  assert property (@(posedge clk_i) !rst_ni || !(valid) || `KEYIND_A.path == `KEYIND_B.path);

  // Phase codes of the scalar register (phase_e in ipk_proto_scalar). From the start of a
  // preparation to the end of t h n, share 0 holds h n, which is public.
  localparam logic [2:0] PhaseDrawT = 3'd1;
  localparam logic [2:0] PhaseTimesH = 3'd2;
  localparam logic [2:0] PhaseTimesT = 3'd3;

  logic share0_public;
  logic carry_public;

  assign share0_public = `KEYIND_A.u_scalar.ctrl_q.phase inside {PhaseDrawT, PhaseTimesH, PhaseTimesT};
  assign carry_public = `KEYIND_A.u_scalar.ctrl_q.phase == PhaseTimesH
      && `KEYIND_A.u_scalar.ctrl_q.word != '0;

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
  `KEYIND_TWIN(u_scalar.ctrl_q)
  `KEYIND_TWIN(u_scalar.parity_q)
  `KEYIND_TWIN(u_scalar.exponent_p_q)
  `KEYIND_TWIN(u_scalar.exponent_n_q)
  `KEYIND_TWIN(u_scalar.exponent_p_parity_q)
  `KEYIND_TWIN(u_scalar.exponent_n_parity_q)
  `KEYIND_TWIN(u_scalar.borrow_p_q)
  `KEYIND_TWIN(u_scalar.borrow_n_q)
  `KEYIND_TWIN(u_scalar.stage_p_q)
  `KEYIND_TWIN(u_scalar.stage_n_q)
  `KEYIND_TWIN(u_scalar.stage_index_q)
  `KEYIND_TWIN(u_scalar.stage_word_q)
  `KEYIND_TWIN(u_scalar.order_carry_q)
  `KEYIND_TWIN(u_scalar.product_bits_q)
  `KEYIND_TWIN(u_scalar.cofactor_q)
  `KEYIND_TWIN_IF(share0_public, u_scalar.share0_q)
  `KEYIND_TWIN_IF(carry_public, u_scalar.shift_q)
  `KEYIND_TWIN_IF(carry_public, u_scalar.carry_q)

`undef KEYIND_TWIN_IF
`undef KEYIND_TWIN
`undef KEYIND_B
`undef KEYIND_A

endmodule
