// Cover points of one core's job controller, bound into every ipk_proto
module ipk_proto_cover
  import ipk_pkg::*;
  import ipk_proto_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input ctrl_t          ctrl_q,
    input field_mode_e    setup_field_mode,
    input logic           curve_edwards,
    input logic           kill_valid_i,
    input logic           kill_ready_o,
    input dispatch_kill_t kill_i,
    input logic           done_valid_o,
    input logic           done_ready_i,
    input core_done_t     done_o,
    input logic           entropy_fail_i
);

  typedef enum logic [3:0] {
    PhaseIdle,
    PhaseHeader,
    PhaseOperands,
    PhaseRandom,
    PhaseCall,
    PhaseKey,
    PhaseScalar,
    PhaseStore,
    PhaseFinish
  } phase_e;

  // Job phase of the running job
  phase_e phase;

  always_comb begin
    unique case (ctrl_q.state)
      StIdle: phase = PhaseIdle;
      StHeader, StSetup: phase = PhaseHeader;
      StStep, StCopy, StStream: phase = PhaseOperands;
      StRandom: phase = PhaseRandom;
      StCall, StCallWait, StSettle: phase = PhaseCall;
      StKey: phase = PhaseKey;
      StSecret, StBlind: phase = PhaseScalar;
      StStore: phase = PhaseStore;
      default: phase = PhaseFinish;
    endcase
  end

  logic done_ok;
  logic kill_running;
  logic kill_queued;
  logic queued_start;
  logic kill_start;
  logic abort_running;
  logic zeroize_running;
  logic entropy_rise;
  logic entropy_q;
  logic done_failed;
  logic stepped_q;

  assign done_ok = done_valid_o && done_ready_i && done_o.status == StatusOk;
  assign kill_running = kill_valid_i && kill_ready_o && phase != PhaseIdle && kill_i.bank == ctrl_q.bank;
  // A kill in the cycle the queued job starts lands on that job, not on the queue
  assign queued_start = ctrl_q.state == StIdle && ctrl_q.reset_cleared && ctrl_q.queued && !ctrl_q.queued_killed;
  assign kill_start = kill_valid_i && kill_ready_o && queued_start && kill_i.bank == ctrl_q.queued_bank;
  assign kill_queued = kill_valid_i && kill_ready_o && ctrl_q.queued && !queued_start && kill_i.bank == ctrl_q.queued_bank;
  assign abort_running = kill_running && kill_i.status == StatusAborted;
  assign zeroize_running = kill_running && kill_i.status == StatusKeyPolicy;
  assign entropy_rise = entropy_fail_i && !entropy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entropy_q <= 1'b0;
    end else begin
      entropy_q <= entropy_fail_i;
    end
  end

  // A job that failed in its steps. The step index has then moved one past the failing check,
  // and it is kept from an earlier job until set-up ends, so the steps of this job are tracked.
  assign done_failed = done_valid_o && done_ready_i && stepped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stepped_q <= 1'b0;
    end else if (ctrl_q.state == StHeader) begin
      stepped_q <= 1'b0;
    end else if (ctrl_q.state == StStep) begin
      stepped_q <= 1'b1;
    end
  end

  // Operations by curve, completed with OK
  sign_p256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && ctrl_q.curve == CurveP256);
  sign_p224 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && ctrl_q.curve == CurveP224);
  sign_b233 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && ctrl_q.curve == CurveB233);
  sign_b283 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && ctrl_q.curve == CurveB283);
  sign_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && ctrl_q.curve == CurveLoaded);
  verify_p256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && ctrl_q.curve == CurveP256);
  verify_p224 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && ctrl_q.curve == CurveP224);
  verify_b233 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && ctrl_q.curve == CurveB233);
  verify_b283 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && ctrl_q.curve == CurveB283);
  verify_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && ctrl_q.curve == CurveLoaded);
  ecdh_p256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && ctrl_q.curve == CurveP256);
  ecdh_p224 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && ctrl_q.curve == CurveP224);
  ecdh_b233 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && ctrl_q.curve == CurveB233);
  ecdh_b283 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && ctrl_q.curve == CurveB283);
  ecdh_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && ctrl_q.curve == CurveLoaded);
  keygen_p256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyGen && ctrl_q.curve == CurveP256);
  keygen_p224 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyGen && ctrl_q.curve == CurveP224);
  keygen_b233 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyGen && ctrl_q.curve == CurveB233);
  keygen_b283 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyGen && ctrl_q.curve == CurveB283);
  keyload_p256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyLoad && ctrl_q.curve == CurveP256);
  keyload_p224 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyLoad && ctrl_q.curve == CurveP224);
  keyload_b233 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyLoad && ctrl_q.curve == CurveB233);
  keyload_b283 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyLoad && ctrl_q.curve == CurveB283);
  point_mul_p256 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && ctrl_q.curve == CurveP256);
  point_mul_p224 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && ctrl_q.curve == CurveP224);
  point_mul_b233 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && ctrl_q.curve == CurveB233);
  point_mul_b283 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && ctrl_q.curve == CurveB283);
  point_mul_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && ctrl_q.curve == CurveLoaded);

  // Operations on Edwards curves, completed with OK
  point_mul_ed25519 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && ctrl_q.curve == CurveEd25519);
  ecdh_ed25519 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && ctrl_q.curve == CurveEd25519);
  keygen_ed25519 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyGen && ctrl_q.curve == CurveEd25519);
  keyload_ed25519 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyLoad && ctrl_q.curve == CurveEd25519);
  eddsa_ed25519 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEddsaVerify && ctrl_q.curve == CurveEd25519);
  point_mul_edwards_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && ctrl_q.curve == CurveLoaded && curve_edwards);
  ecdh_edwards_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && ctrl_q.curve == CurveLoaded && curve_edwards);
  eddsa_loaded :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEddsaVerify && ctrl_q.curve == CurveLoaded);

  // Both EdDSA equations, accepting and rejecting at the compare (step 29)
  eddsa_cofactorless_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEddsaVerify && !ctrl_q.cofactored);
  eddsa_cofactored_ok :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEddsaVerify && ctrl_q.cofactored);
  eddsa_cofactorless_reject :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusSigInvalid && ctrl_q.op == OpEddsaVerify && !ctrl_q.cofactored && ctrl_q.step == 5'd30);
  eddsa_cofactored_reject :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusSigInvalid && ctrl_q.op == OpEddsaVerify && ctrl_q.cofactored && ctrl_q.step == 5'd30);

  // Failures of the Edwards checks: Euler's criterion, A, the range of S and k, R out of range
  // and off the curve, h Q and the result at the identity
  edwards_euler_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusCurveInvalid && curve_edwards && ctrl_q.step == 5'd1);
  eddsa_a_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusPointInvalid && ctrl_q.op == OpEddsaVerify && ctrl_q.step == 5'd5);
  eddsa_a_curve :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusPointInvalid && ctrl_q.op == OpEddsaVerify && ctrl_q.step == 5'd7);
  eddsa_scalar_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusSigInvalid && ctrl_q.op == OpEddsaVerify && ctrl_q.step == 5'd12);
  eddsa_r_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusSigInvalid && ctrl_q.op == OpEddsaVerify && ctrl_q.step == 5'd18);
  eddsa_r_curve :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusSigInvalid && ctrl_q.op == OpEddsaVerify && ctrl_q.step == 5'd20);
  edwards_peer_small_order :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusPointInvalid && ctrl_q.op == OpEcdh && curve_edwards && ctrl_q.step == 5'd13);
  edwards_result_identity :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_failed && done_o.status == StatusPointInvalid && ctrl_q.op == OpPointMul && curve_edwards && ctrl_q.step == 5'd22);

  // Operations by field type, completed with OK
  sign_prime :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && setup_field_mode == FieldPrime);
  sign_binary_fast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && setup_field_mode == FieldBinaryFast);
  sign_binary_mont :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaSign && setup_field_mode == FieldBinaryMont);
  verify_prime :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && setup_field_mode == FieldPrime);
  verify_binary_fast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && setup_field_mode == FieldBinaryFast);
  verify_binary_mont :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdsaVerify && setup_field_mode == FieldBinaryMont);
  ecdh_prime :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && setup_field_mode == FieldPrime);
  ecdh_binary_fast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && setup_field_mode == FieldBinaryFast);
  ecdh_binary_mont :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpEcdh && setup_field_mode == FieldBinaryMont);
  keygen_prime :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyGen && setup_field_mode == FieldPrime);
  keygen_binary_fast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyGen && setup_field_mode == FieldBinaryFast);
  keyload_prime :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyLoad && setup_field_mode == FieldPrime);
  keyload_binary_fast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpKeyLoad && setup_field_mode == FieldBinaryFast);
  point_mul_prime :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && setup_field_mode == FieldPrime);
  point_mul_binary_fast :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && setup_field_mode == FieldBinaryFast);
  point_mul_binary_mont :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.op == OpPointMul && setup_field_mode == FieldBinaryMont);

  // Word counts of field and order, completed with OK
  prime_words_p_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd2);
  prime_words_p_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd3);
  prime_words_p_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd4);
  prime_words_p_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd5);
  prime_words_p_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd6);
  prime_words_p_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd7);
  prime_words_p_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd8);
  prime_words_p_9 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode == FieldPrime && ctrl_q.words_p == 4'd9);
  binary_words_p_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd2);
  binary_words_p_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd3);
  binary_words_p_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd4);
  binary_words_p_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd5);
  binary_words_p_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd6);
  binary_words_p_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd7);
  binary_words_p_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd8);
  binary_words_p_9 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && setup_field_mode != FieldPrime && ctrl_q.words_p == 4'd9);
  words_n_2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd2);
  words_n_3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd3);
  words_n_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd4);
  words_n_5 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd5);
  words_n_6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd6);
  words_n_7 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd7);
  words_n_8 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd8);
  words_n_9 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_ok && ctrl_q.words_n == 4'd9);

  // Ring abort against the job phase
  abort_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kill_queued && kill_i.status == StatusAborted);
  abort_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseHeader);
  abort_operands :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseOperands);
  abort_random :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseRandom);
  abort_call :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseCall);
  abort_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseKey);
  abort_scalar :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseScalar);
  abort_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseStore);
  abort_finish :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_running && phase == PhaseFinish);

  // Kill in the cycle the queued job starts
  kill_at_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kill_start);

  // Key zeroize against the job phase
  zeroize_queued :
  cover property (@(posedge clk_i) disable iff (!rst_ni) kill_queued && kill_i.status == StatusKeyPolicy);
  zeroize_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseHeader);
  zeroize_operands :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseOperands);
  zeroize_random :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseRandom);
  zeroize_call :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseCall);
  zeroize_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseKey);
  zeroize_scalar :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseScalar);
  zeroize_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseStore);
  zeroize_finish :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_running && phase == PhaseFinish);

  // Entropy failure against the job phase
  entropy_fail_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && phase == PhaseIdle);
  entropy_fail_public :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && phase != PhaseIdle && !ctrl_q.secret);
  entropy_fail_secret_header :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseHeader);
  entropy_fail_secret_operands :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseOperands);
  entropy_fail_secret_random :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseRandom);
  entropy_fail_secret_call :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseCall);
  entropy_fail_secret_key :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseKey);
  entropy_fail_secret_scalar :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseScalar);
  entropy_fail_secret_store :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseStore);
  entropy_fail_secret_finish :
  cover property (@(posedge clk_i) disable iff (!rst_ni) entropy_rise && ctrl_q.secret && phase == PhaseFinish);

endmodule

bind ipk_proto ipk_proto_cover u_proto_cover (.*);
