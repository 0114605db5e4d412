// Job controller of one core, with its units.
// We take a dispatched job from its staging bank, set up the curve in the multiplier, the ALU
// and the check unit, and run the operation as a fixed list of steps from ipk_proto_steps. The
// list depends only on the operation, and loop bounds only on the curve. The step decisions are
// made in ipk_proto_ctrl and the operand and access paths in ipk_proto_path. This module holds
// the control register with its parity, the staging banks, the copy, set-up and random engines
// and the scalar register.
module ipk_proto
  import ipk_pkg::*;
  import ipk_proto_pkg::*;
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
    output logic        job_secret_o,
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

  ctrl_t ctrl_q, ctrl_d;
  logic ctrl_parity_q;
  step_t step;
  word_t ram_rdata;
  bit_length_t bits_p;
  bit_length_t bits_n;

  logic steps_supported;
  logic [2:0] setup_compare_bound;
  logic loaded;
  field_mode_e setup_field_mode;
  logic curve_edwards;

  assign loaded = (ctrl_q.curve == CurveLoaded);
  // A loaded table names its form in the header, a ROM curve in its ROM mode
  assign curve_edwards = loaded ? (ctrl_q.header[3:0] == 4'd2) : rom_mode_i.edwards;

  // Step list
  ipk_proto_steps #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_steps (
      .op_i           (ctrl_q.op),
      .curve_i        (ctrl_q.curve),
      .key_in_slot_i  (ctrl_q.key_in_slot),
      .field_i        (setup_field_mode),
      .edwards_i      (curve_edwards),
      .cofactored_i   (ctrl_q.cofactored),
      .compare_bound_i(setup_compare_bound),
      .index_i        (ctrl_q.step),
      .step_o         (step),
      .supported_o    (steps_supported)
  );

  // Curve and operand geometry
  stage_addr_t address_p;
  stage_addr_t address_n;
  word_count_t step_chunks;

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
  logic copy_mask_read;
  chunk_index_t copy_mask_chunk;

  ipk_proto_copy #(
      .cmd_t  (copy_cmd_t),
      .rf_wr_t(rf_wr_t)
  ) u_copy (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clear_i       (ctrl_q.state == StFinish),
      .start_i       (copy_start),
      .cmd_i         (copy_cmd),
      .masked_i      (step.bank),
      .busy_o        (copy_busy),
      .parity_error_o(copy_parity_error),
      .done_o        (copy_done),
      .less_o        (copy_less),
      .nonzero_o     (copy_nonzero),
      .ram_valid_o   (copy_ram_valid),
      .ram_addr_o    (copy_ram_addr),
      .ram_rdata_i   (ram_rdata),
      .mask_read_o   (copy_mask_read),
      .mask_chunk_o  (copy_mask_chunk),
      .mask_data_i   (host_rd_data_i),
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
  chunk_t scalar_mask;
  chunk_t scalar_data;
  logic [ScalarChunkBits-1:0] scalar_chunk;

  // A drawn k or d sits in the register file in the clear, so it is masked on the read data
  // wires, and the scalar register takes k XOR m and m as from any other secret load
  // A public load with the clear flag writes zeros, which gives the cofactored EdDSA compare
  // its u2 = 0
  always_comb begin
    unique case (step.flag)
      StepFlagUnmasked: scalar_data = host_rd_data_i ^ scalar_mask;
      StepFlagClear: scalar_data = '0;
      default: scalar_data = host_rd_data_i;
    endcase
  end

  // Blinding of the scalar register: h is loaded, the preparation draws t and the mask, and
  // the secret load that follows leaves k + t h n in shares
  logic scalar_rand_ready;
  logic scalar_blind_busy;
  logic scalar_blind_start;
  loop_count_t scalar_slots;
  logic scalar_parity_error;
  logic scalar_invalid;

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
      .load_data_i    (scalar_data),
      .load_mask_i    (scalar_mask),
      .blind_start_i  (scalar_blind_start),
      .rand_valid_i   (rng_valid_i),
      .rand_ready_o   (scalar_rand_ready),
      .rand_i         (rng_i),
      .blind_busy_o   (scalar_blind_busy),
      .slots_o        (scalar_slots),
      .parity_error_o (scalar_parity_error),
      .range_invalid_o(scalar_invalid),
      .scalar_req_i   (scalar_req_i),
      .scalar_rsp_o   (scalar_rsp_o)
  );

  // Curve set-up
  logic setup_start;
  logic setup_done;
  logic setup_mismatch;
  logic setup_invalid;
  logic setup_a_minus_3;
  logic setup_parity_error;
  logic setup_ram_valid;
  stage_addr_t setup_ram_addr;
  logic setup_wr_valid;
  rf_wr_t setup_wr;

  // Dummy-row seed, one random word for a secret job
  word_t seed_q;
  logic seed_ready;
  logic seed_take;

  assign seed_ready = (ctrl_q.state == StHeader) && (ctrl_q.count == count_t'(HeaderSeed));
  assign seed_take  = seed_ready && rng_valid_i;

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
      .cfg_t  (cfg_t),
      .rf_wr_t(rf_wr_t)
  ) u_setup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (setup_start),
      .abort_i        (ctrl_q.state == StFinish),
      .words_p_i      (ctrl_q.words_p),
      .words_n_i      (ctrl_q.words_n),
      .mode_i         (rom_mode_i),
      .loaded_i       (loaded),
      .header_i       (ctrl_q.header),
      .seed_i         (seed_q),
      .done_o         (setup_done),
      .mismatch_o     (setup_mismatch),
      .invalid_o      (setup_invalid),
      .field_mode_o   (setup_field_mode),
      .a_minus_3_o    (setup_a_minus_3),
      .compare_bound_o(setup_compare_bound),
      .bits_p_o       (bits_p),
      .bits_n_o       (bits_n),
      .parity_error_o (setup_parity_error),
      .ram_valid_o    (setup_ram_valid),
      .ram_addr_o     (setup_ram_addr),
      .ram_rdata_i    (ram_rdata),
      .rom_item_o     (rom_item_o),
      .rom_word_o     (rom_word_o),
      .rom_word_i     (rom_word_i),
      .rf_wr_valid_o  (setup_wr_valid),
      .rf_wr_o        (setup_wr),
      .cfg_valid_o    (cfg_valid_o),
      .cfg_o          (cfg_o),
      .mul_cfg_busy_i (mul_cfg_busy_i),
      .alu_cfg_busy_i (alu_cfg_busy_i)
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

  // Random fills and scalar draws
  logic random_start;
  logic random_rng_ready;
  logic random_busy;
  logic random_done;
  logic random_parity_error;
  logic random_ram_valid;
  stage_addr_t random_ram_addr;
  logic random_wr_valid;
  rf_wr_t random_wr;

  assign rng_ready_o = random_rng_ready || seed_ready || scalar_rand_ready;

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

  // Data paths
  logic secret_last;
  logic store_last;
  logic key_take;
  logic key_read;
  logic key_answer;
  logic key_last_word;
  logic key_settled;
  logic [6:0] cofactor_bits;

  ipk_proto_path #(
      .ctrl_t     (ctrl_t),
      .step_t     (step_t),
      .cmd_t      (copy_cmd_t),
      .rf_rd_req_t(rf_rd_req_t),
      .rf_wr_t    (rf_wr_t),
      .key_req_t  (key_req_t),
      .key_rsp_t  (key_rsp_t)
  ) u_path (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ctrl_i            (ctrl_q),
      .step_i            (step),
      .field_mode_i      (setup_field_mode),
      .bits_p_i          (bits_p),
      .bits_n_i          (bits_n),
      .address_p_o       (address_p),
      .address_n_o       (address_n),
      .step_chunks_o     (step_chunks),
      .copy_cmd_o        (copy_cmd),
      .cofactor_bits_o   (cofactor_bits),
      .stream_read_i     (stream_read),
      .stream_data_i     (stream_data),
      .stream_chunk_i    (stream_chunk),
      .secret_last_o     (secret_last),
      .scalar_load_o     (scalar_load),
      .scalar_chunk_o    (scalar_chunk),
      .mask_o            (scalar_mask),
      .store_last_o      (store_last),
      .key_req_valid_o   (key_req_valid_o),
      .key_req_ready_i   (key_req_ready_i),
      .key_req_o         (key_req_o),
      .key_rsp_valid_i   (key_rsp_valid_i),
      .key_rsp_i         (key_rsp_i),
      .key_take_o        (key_take),
      .key_read_o        (key_read),
      .key_answer_o      (key_answer),
      .key_last_word_o   (key_last_word),
      .key_settled_o     (key_settled),
      .setup_ram_valid_i (setup_ram_valid),
      .setup_ram_addr_i  (setup_ram_addr),
      .setup_wr_valid_i  (setup_wr_valid),
      .setup_wr_i        (setup_wr),
      .random_ram_valid_i(random_ram_valid),
      .random_ram_addr_i (random_ram_addr),
      .random_wr_valid_i (random_wr_valid),
      .random_wr_i       (random_wr),
      .copy_ram_valid_i  (copy_ram_valid),
      .copy_ram_addr_i   (copy_ram_addr),
      .copy_mask_read_i  (copy_mask_read),
      .copy_mask_chunk_i (copy_mask_chunk),
      .copy_wr_valid_i   (copy_wr_valid),
      .copy_wr_i         (copy_wr),
      .core_ram_valid_o  (core_ram_valid),
      .core_ram_write_o  (core_ram_write),
      .core_ram_addr_o   (core_ram_addr),
      .core_ram_wdata_o  (core_ram_wdata),
      .host_rd_valid_o   (host_rd_valid_o),
      .host_rd_o         (host_rd_o),
      .host_rd_data_i    (host_rd_data_i),
      .host_wr_valid_o   (host_wr_valid_o),
      .host_wr_o         (host_wr_o)
  );

  // Parity of the controller, the set-up sequencer, the copy engine and the bank states
  logic parity_any;

  assign parity_any = (^ctrl_q != ctrl_parity_q) || setup_parity_error || copy_parity_error ||
      stage_parity_error || random_parity_error || scalar_parity_error;

  // Step decisions
  ipk_proto_ctrl #(
      .ctrl_t   (ctrl_t),
      .step_t   (step_t),
      .kill_t   (kill_t),
      .done_t   (done_t),
      .call_t   (call_t),
      .check_t  (check_t),
      .key_rsp_t(key_rsp_t)
  ) u_ctrl (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .ctrl_i               (ctrl_q),
      .ctrl_o               (ctrl_d),
      .parity_i             (parity_any),
      .step_i               (step),
      .steps_supported_i    (steps_supported),
      .dispatch_take_i      (dispatch_take),
      .dispatch_bank_i      (dispatch_i.bank),
      .kill_take_i          (kill_take),
      .kill_i               (kill_i),
      .done_valid_o         (done_valid_o),
      .done_ready_i         (done_ready_i),
      .done_o               (done_o),
      .ram_rdata_i          (ram_rdata),
      .rom_valid_i          (rom_valid_i),
      .rom_mode_i           (rom_mode_i),
      .rom_header_i         (rom_header_i),
      .setup_start_o        (setup_start),
      .setup_done_i         (setup_done),
      .setup_mismatch_i     (setup_mismatch),
      .setup_invalid_i      (setup_invalid),
      .setup_a_minus_3_i    (setup_a_minus_3),
      .setup_compare_bound_i(setup_compare_bound),
      .seed_take_i          (seed_take),
      .bits_p_i             (bits_p),
      .bits_n_i             (bits_n),
      .scalar_slots_i       (scalar_slots),
      .cofactor_bits_i      (cofactor_bits),
      .copy_start_o         (copy_start),
      .copy_done_i          (copy_done),
      .copy_less_i          (copy_less),
      .copy_nonzero_i       (copy_nonzero),
      .random_start_o       (random_start),
      .random_done_i        (random_done),
      .stream_data_i        (stream_data),
      .stream_last_i        (stream_last),
      .chunk_zero_i         (chunk_zero),
      .secret_last_i        (secret_last),
      .store_last_i         (store_last),
      .blind_busy_i         (scalar_blind_busy),
      .scalar_invalid_i     (scalar_invalid),
      .key_take_i           (key_take),
      .key_read_i           (key_read),
      .key_answer_i         (key_answer),
      .key_last_word_i      (key_last_word),
      .key_settled_i        (key_settled),
      .key_rsp_valid_i      (key_rsp_valid_i),
      .key_rsp_i            (key_rsp_i),
      .call_valid_o         (call_valid_o),
      .call_ready_i         (call_ready_i),
      .call_o               (call_o),
      .seq_busy_i           (seq_busy_i),
      .seq_done_i           (seq_done_i),
      .mul_req_valid_i      (mul_req_valid_i),
      .alu_req_valid_i      (alu_req_valid_i),
      .check_valid_o        (check_valid_o),
      .check_o              (check_o),
      .check_close_o        (check_close_o),
      .fail_valid_o         (fail_valid_o),
      .fail_status_o        (fail_status_o),
      .chk_error_i          (chk_error_i),
      .chk_status_i         (chk_status_i),
      .entropy_fail_i       (entropy_fail_i),
      .seq_abort_o          (seq_abort_o),
      .zeroize_o            (zeroize_o),
      .mul_zeroize_o        (mul_zeroize_o),
      .chk_clear_o          (chk_clear_o)
  );

  // Control register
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

  assign scalar_clear = (ctrl_q.state == StFinish);
  assign dispatch_ready_o = !ctrl_q.queued;
  assign kill_ready_o = 1'b1;
  assign release_ready_o = 1'b1;
  assign busy_o = (ctrl_q.state != StIdle);
  assign job_secret_o = ctrl_q.secret;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_busy |-> ctrl_q.state == StCopy ||
                   ctrl_q.state == StFinish)
  else $error("copy engine running outside a copy step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) random_busy |-> ctrl_q.state ==
                   StRandom || ctrl_q.state == StFinish)
  else $error("random fill running outside a random step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (host_rd_valid_o || host_wr_valid_o)
                   |-> !seq_busy_i)
  else $error("register file access while the sequencer runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_take |-> !ctrl_q.queued)
  else $error("dispatch while a job is queued");
`endif

endmodule
