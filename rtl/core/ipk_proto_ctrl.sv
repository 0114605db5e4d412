// Job controller of one core.
// We work through the step list of the job, one step at a time: header checks, curve set-up,
// operand copies, register-file streams, routine calls, key slot accesses and result stores.
// Here the next control state, the start strobes, the routine calls, the failure status and the
// zeroize edge are decided. The control register itself and its parity are held in ipk_proto.
module ipk_proto_ctrl
  import ipk_pkg::*;
  import ipk_proto_pkg::*;
#(
    parameter type ctrl_t = ipk_proto_pkg::ctrl_t,
    parameter type step_t = ipk_pkg::step_t,
    parameter type kill_t = ipk_pkg::dispatch_kill_t,
    parameter type done_t = ipk_pkg::core_done_t,
    parameter type call_t = ipk_pkg::seq_call_t,
    parameter type check_t = ipk_pkg::check_req_t,
    parameter type key_rsp_t = ipk_pkg::key_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Control register
    input  ctrl_t ctrl_i,
    output ctrl_t ctrl_o,
    input  logic  parity_i,
    input  step_t step_i,
    input  logic  steps_supported_i,

    // Scheduler
    input  logic  dispatch_take_i,
    input  logic  dispatch_bank_i,
    input  logic  kill_take_i,
    input  kill_t kill_i,
    output logic  done_valid_o,
    input  logic  done_ready_i,
    output done_t done_o,

    // Job header and curve ROM
    input word_t       ram_rdata_i,
    input logic        rom_valid_i,
    input curve_mode_t rom_mode_i,
    input word_t       rom_header_i,

    // Set-up, seed and geometry
    output logic              setup_start_o,
    input  logic              setup_done_i,
    input  logic              setup_mismatch_i,
    input  logic              setup_invalid_i,
    input  logic              setup_a_minus_3_i,
    input  logic        [2:0] setup_compare_bound_i,
    input  logic              seed_take_i,
    input  bit_length_t       bits_p_i,
    input  bit_length_t       bits_n_i,
    input  loop_count_t       scalar_slots_i,
    input  logic        [6:0] cofactor_bits_i,

    // Step engines
    output logic copy_start_o,
    input  logic copy_done_i,
    input  logic copy_less_i,
    input  logic copy_nonzero_i,
    output logic random_start_o,
    input  logic random_done_i,
    input  logic stream_data_i,
    input  logic stream_last_i,
    input  logic chunk_zero_i,
    input  logic secret_last_i,
    input  logic store_last_i,
    input  logic blind_busy_i,
    input  logic scalar_invalid_i,

    // Key slots
    input logic     key_take_i,
    input logic     key_read_i,
    input logic     key_answer_i,
    input logic     key_last_word_i,
    input logic     key_settled_i,
    input logic     key_rsp_valid_i,
    input key_rsp_t key_rsp_i,

    // Sequencer
    output logic  call_valid_o,
    input  logic  call_ready_i,
    output call_t call_o,
    input  logic  seq_busy_i,
    input  logic  seq_done_i,
    input  logic  mul_req_valid_i,
    input  logic  alu_req_valid_i,

    // Checks
    output logic    check_valid_o,
    output check_t  check_o,
    output logic    check_close_o,
    output logic    fail_valid_o,
    output status_e fail_status_o,
    input  logic    chk_error_i,
    input  status_e chk_status_i,
    input  logic    entropy_fail_i,

    // Zeroize
    output logic seq_abort_o,
    output logic zeroize_o,
    output logic mul_zeroize_o,
    output logic chk_clear_o
);

  logic loaded;
  logic abort_job;
  logic key_request_open;

  assign loaded = (ctrl_i.curve == CurveLoaded);

  // Job word, size word and curve header
  stage_job_word_t job_word;
  stage_size_word_t size_word;
  logic supported;
  logic header_ok;
  logic header_fail;
  status_e header_fail_status;

  assign job_word  = stage_job_word_t'(ram_rdata_i);
  assign size_word = stage_size_word_t'(ram_rdata_i);

  logic unused_header;
  assign unused_header = ^{job_word.spare_hi, job_word.spare_lo, job_word.flags[7:4],
                           size_word.spare};

  // Step, mode and key fields that only the data paths read
  logic unused_fields;
  assign unused_fields = ^{step_i, rom_mode_i, key_rsp_i};

  // A ROM curve's staged table must carry the ROM's own header and word counts
  assign supported = steps_supported_i && (rom_valid_i || loaded);
  assign header_ok = loaded || ((ctrl_i.header == rom_header_i) &&
      (rom_mode_i.words_p == ctrl_i.words_p) && (rom_mode_i.words_n == ctrl_i.words_n));
  assign header_fail = (ctrl_i.state == StHeader) && (ctrl_i.count == count_t'(HeaderLast)) &&
      (ctrl_i.op != OpNop) && (!supported || !header_ok);
  assign header_fail_status = !supported ? StatusBadDescriptor : StatusCurveInvalid;

  // Curve set-up start, after the seed of a secret job
  assign setup_start_o = (ctrl_i.state == StHeader) && !abort_job &&
      (((ctrl_i.count == count_t'(HeaderLast)) && !ctrl_i.secret && (ctrl_i.op != OpNop) &&
        supported && header_ok) || (ctrl_i.count == count_t'(HeaderStart)));

  assign random_start_o = (ctrl_i.state == StStep) && (step_i.kind == StepKindRandom) &&
      !seq_busy_i && !abort_job;

  // Routine calls
  loop_count_t call_bound;

  always_comb begin
    unique case (step_i.bound)
      StepBoundWindowsP: call_bound = loop_count_t'((bits_p_i + bit_length_t'(3)) >> 2);
      StepBoundWindowsN: call_bound = loop_count_t'((bits_n_i + bit_length_t'(3)) >> 2);
      StepBoundBitsN: call_bound = loop_count_t'(bits_n_i);
      StepBoundCompare: begin
        call_bound = loaded ? loop_count_t'(setup_compare_bound_i) :
            loop_count_t'(ctrl_i.order_below_field);
      end
      StepBoundSlots: call_bound = scalar_slots_i;
      StepBoundCofactor: call_bound = loop_count_t'(ctrl_i.cofactor_bits);
      default: call_bound = '0;
    endcase
  end

  // Call flag 0 selects the point formulas for a = p - 3, which both ROM prime curves have, or
  // on an Edwards curve for a = p - 1, which edwards25519 has. Flag 1 picks the cofactored
  // equation of an EdDSA verification. The compare bound is the largest j with j n below p,
  // which is 1 or 0 for cofactor 1. Set-up counts it for a loaded curve.
  assign call_valid_o = (ctrl_i.state == StCall);
  assign call_o.routine = step_i.routine;
  assign call_o.secret = ctrl_i.secret;
  assign call_o.bound = call_bound;
  assign call_o.flags = CallFlagBits'({ctrl_i.cofactored, ctrl_i.a_minus_3});
  assign check_valid_o = call_valid_o && call_ready_i && step_i.checked;
  assign check_o = step_i.check;
  assign check_close_o = (ctrl_i.state == StSettle) && step_i.checked &&
      (ctrl_i.count == count_t'(SettleCycles - 1));

  // Failures raised by the controller
  logic flag_failed;
  logic step_fail;

  always_comb begin
    unique case (step_i.flag)
      StepFlagPoint: flag_failed = ctrl_i.point_bad;
      StepFlagSignature: flag_failed = ctrl_i.signature_bad;
      StepFlagScalar: flag_failed = ctrl_i.scalar_bad;
      default: flag_failed = 1'b0;
    endcase
  end

  always_comb begin
    step_fail = 1'b0;
    if (ctrl_i.state == StStep && !seq_busy_i && step_i.kind == StepKindFail) begin
      step_fail = flag_failed;
    end else if (stream_last_i && step_i.kind == StepKindZero && step_i.flag != StepFlagRedraw) begin
      step_fail = ctrl_i.all_zero && chunk_zero_i;
    end
  end

  // A parity error while no job runs is reported by the next job, because the check unit
  // is cleared at job start
  logic pending_report;

  assign pending_report = (ctrl_i.state == StHeader) && (ctrl_i.count == count_t'(1)) &&
      ctrl_i.fault_pending;
  // A staged ROM table whose p or n differs from the ROM is a staging fault, and a loaded
  // table outside the acceptance rules is CURVE_INVALID
  logic table_fail;

  assign table_fail   = (ctrl_i.state == StSetup) && setup_done_i &&
      (setup_mismatch_i || setup_invalid_i);

  // Entropy failure of a secret job from its first header cycle until its done is presented,
  // and a refused key slot access. The job word is read in the second header cycle, so a
  // failure in the first two is held and counted in the third, once the job is known to be
  // secret. The finish phase counts, because the status is not final until the done.
  logic job_running;
  logic entropy_early;
  logic entropy_fail;
  logic key_fail;

  assign job_running = !(ctrl_i.state inside {StIdle, StFinish, StDone});
  assign entropy_early = (ctrl_i.state == StHeader) && (ctrl_i.count == count_t'(2)) &&
      ctrl_i.entropy_held;
  assign entropy_fail = !(ctrl_i.state inside {StIdle, StDone}) && ctrl_i.secret &&
      (entropy_fail_i || entropy_early);
  assign key_fail = job_running && key_rsp_valid_i && (key_rsp_i.denied || key_rsp_i.stale);
  assign fail_valid_o = step_fail || header_fail || pending_report || table_fail ||
      entropy_fail || key_fail;

  always_comb begin
    if (pending_report || (table_fail && setup_mismatch_i)) begin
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
      fail_status_o = step_i.status;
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

  assign post_reset = (ctrl_i.state == StIdle) && !ctrl_i.reset_cleared;

  assign units_quiet = !mul_req_valid_i && !alu_req_valid_i;
  assign finish_edge = (ctrl_i.state == StFinish) && (ctrl_i.count == '0) &&
      (units_quiet || ctrl_i.quiet_wait == '1);
  // A key request that ipk_keys holds off stays up until it is taken, because a request must
  // not change while stalled. The abort follows in the cycle of the take.
  assign key_request_open = (ctrl_i.state == StKey) && (ctrl_i.key_phase == 2'd2) && !key_take_i;
  assign abort_job = (chk_error_i || ctrl_i.killed) &&
      !(ctrl_i.state inside {StIdle, StFinish, StDone}) && !key_request_open;
  assign copy_start_o = (ctrl_i.state == StStep) && (step_i.kind == StepKindCopy) && !seq_busy_i &&
      !abort_job;

  // Kill routing. A kill lands on the job that holds its bank after this cycle, and is ignored
  // once that job's done is presented. A queued job that starts in the cycle of its kill takes
  // the kill as the running job, so it still ends through the finish phase with one done.
  logic queued_start;
  logic queued_report;
  logic running_held;
  logic queue_held;
  logic queue_bank;
  logic kill_running;
  logic kill_queued;

  assign queued_start = (ctrl_i.state == StIdle) && ctrl_i.reset_cleared && ctrl_i.queued &&
      !ctrl_i.queued_killed;
  assign queued_report = (ctrl_i.state == StIdle) && ctrl_i.reset_cleared && ctrl_i.queued_killed;
  assign running_held = !(ctrl_i.state inside {StIdle, StDone});
  assign queue_held = dispatch_take_i || (ctrl_i.queued && !queued_start && !queued_report);
  assign queue_bank = dispatch_take_i ? dispatch_bank_i : ctrl_i.queued_bank;
  assign kill_running = kill_take_i && ((running_held && kill_i.bank == ctrl_i.bank) ||
      (queued_start && kill_i.bank == ctrl_i.queued_bank));
  assign kill_queued = kill_take_i && !kill_running && queue_held && kill_i.bank == queue_bank;

  // Status of a finished job, and its result length
  status_e final_status;
  result_words_t result_words;

  always_comb begin
    unique case (ctrl_i.op)
      OpPointMul, OpKeyLoad, OpKeyGen: result_words = result_words_t'({ctrl_i.words_p, 1'b0});
      OpEcdh: result_words = result_words_t'(ctrl_i.words_p);
      OpEcdsaSign: result_words = result_words_t'({ctrl_i.words_n, 1'b0});
      default: result_words = '0;
    endcase
  end

  // A kill or an entropy failure in the last finish cycle still sets the status, because the
  // done is not yet presented and the check unit would only see the failure a cycle later
  always_comb begin
    if (kill_running) begin
      final_status = kill_i.status;
    end else if (ctrl_i.killed) begin
      final_status = ctrl_i.kill_status;
    end else if (chk_error_i) begin
      final_status = chk_status_i;
    end else if (entropy_fail) begin
      final_status = StatusEntropyFail;
    end else begin
      final_status = StatusOk;
    end
  end

  // Controller
  always_comb begin
    ctrl_o = ctrl_i;

    if (parity_i && (ctrl_i.state inside {StIdle, StDone})) begin
      ctrl_o.fault_pending = 1'b1;
    end else if (pending_report) begin
      ctrl_o.fault_pending = 1'b0;
    end

    // Queue and kill bookkeeping
    if (dispatch_take_i) begin
      ctrl_o.queued = 1'b1;
      ctrl_o.queued_bank = dispatch_bank_i;
      ctrl_o.queued_killed = 1'b0;
    end
    if (kill_running) begin
      ctrl_o.killed = 1'b1;
      ctrl_o.kill_status = kill_i.status;
    end
    if (kill_queued) begin
      ctrl_o.queued_killed = 1'b1;
      ctrl_o.queued_kill_status = kill_i.status;
    end

    if (abort_job) begin
      ctrl_o.state = StFinish;
      ctrl_o.count = '0;
    end else begin
      unique case (ctrl_i.state)
        // After reset the datapath is cleared once before the first job, because the register
        // file and the unit pipelines hold data flops without reset
        StIdle: begin
          if (!ctrl_i.reset_cleared) begin
            ctrl_o.count = ctrl_i.count + 1'b1;
            if (ctrl_i.count == count_t'(ZeroizeCycles - 1)) begin
              ctrl_o.reset_cleared = 1'b1;
              ctrl_o.count = '0;
            end
          end else if (queued_start) begin
            ctrl_o.queued = dispatch_take_i;
            ctrl_o.bank = ctrl_i.queued_bank;
            ctrl_o.killed = kill_running;
            ctrl_o.secret = 1'b0;
            ctrl_o.state = StHeader;
            ctrl_o.count = '0;
            ctrl_o.point_bad = 1'b0;
            ctrl_o.signature_bad = 1'b0;
            ctrl_o.scalar_bad = 1'b0;
            ctrl_o.cofactored = 1'b0;
            ctrl_o.cofactor_bits = '0;
          end else if (ctrl_i.queued_killed && done_ready_i) begin
            // A killed queued job reports done without running
            ctrl_o.queued = dispatch_take_i;
            ctrl_o.queued_killed = 1'b0;
          end
        end

        StHeader: begin
          ctrl_o.count = ctrl_i.count + 1'b1;
          if (ctrl_i.count == '0) begin
            ctrl_o.entropy_held = entropy_fail_i;
          end else if (ctrl_i.count == count_t'(1)) begin
            ctrl_o.entropy_held = ctrl_i.entropy_held || entropy_fail_i;
          end
          if (ctrl_i.count == count_t'(1)) begin
            ctrl_o.op = job_word.op;
            ctrl_o.curve = job_word.curve;
            ctrl_o.digest_bits = job_word.digest_bits;
            ctrl_o.a_minus_3 = job_word.curve inside {CurveP256, CurveP224, CurveEd25519};
            ctrl_o.cofactored = job_word.flags[3] && (job_word.op == OpEddsaVerify);
            ctrl_o.secret = job_word.op inside {OpEcdsaSign, OpEcdh, OpKeyGen, OpKeyLoad,
                                                OpPointMul};
            ctrl_o.key_in_slot = job_word.flags[0] && (job_word.op inside {OpEcdsaSign, OpEcdh});
            ctrl_o.slot = job_word.slot;
            ctrl_o.context_id = job_word.context_id;
            ctrl_o.usage = '{ecdh: job_word.flags[2], sign: job_word.flags[1]};
          end else if (ctrl_i.count == count_t'(2)) begin
            ctrl_o.words_p = size_word.words_p;
            ctrl_o.words_n = size_word.words_n;
            ctrl_o.digest_words = size_word.digest_words;
            ctrl_o.key_generation = size_word.key_generation;
          end else if (ctrl_i.count == count_t'(3)) begin
            ctrl_o.header = ram_rdata_i;
          end else if (ctrl_i.count == count_t'(HeaderLast)) begin
            ctrl_o.count = '0;
            if (ctrl_i.op == OpNop || !supported || !header_ok) begin
              ctrl_o.state = StFinish;
            end else if (ctrl_i.secret) begin
              ctrl_o.count = count_t'(HeaderSeed);
            end else begin
              ctrl_o.state = StSetup;
            end
          end else if (ctrl_i.count == count_t'(HeaderSeed)) begin
            ctrl_o.count = seed_take_i ? count_t'(HeaderStart) : ctrl_i.count;
          end else if (ctrl_i.count == count_t'(HeaderStart)) begin
            ctrl_o.state = StSetup;
            ctrl_o.count = '0;
          end
        end

        StSetup: begin
          if (setup_done_i) begin
            if (loaded) begin
              ctrl_o.a_minus_3 = setup_a_minus_3_i;
            end
            ctrl_o.state = StStep;
            ctrl_o.step  = '0;
            ctrl_o.count = '0;
          end
        end

        StStep: begin
          ctrl_o.count = '0;
          if (!seq_busy_i) begin
            unique case (step_i.kind)
              StepKindCopy: ctrl_o.state = StCopy;
              StepKindOne, StepKindMove, StepKindScalar, StepKindZero: begin
                ctrl_o.state = StStream;
                ctrl_o.all_zero = 1'b1;
              end
              StepKindCall: ctrl_o.state = StCall;
              StepKindFail: ctrl_o.step = ctrl_i.step + 1'b1;
              StepKindRandom: ctrl_o.state = StRandom;
              StepKindSecret: ctrl_o.state = StSecret;
              StepKindStore: ctrl_o.state = StStore;
              StepKindBlind: ctrl_o.state = StBlind;
              StepKindCofactor: begin
                ctrl_o.state = StStream;
                ctrl_o.all_zero = 1'b1;
              end
              StepKindKeyWrite, StepKindKeyRead: begin
                ctrl_o.state = StKey;
                ctrl_o.key_phase = 2'd0;
              end
              StepKindKeyCommit: begin
                ctrl_o.state = StKey;
                ctrl_o.key_phase = 2'd2;
              end
              default: ctrl_o.state = StFinish;
            endcase
          end
        end

        StCopy: begin
          if (copy_done_i) begin
            unique case (step_i.flag)
              StepFlagPoint: ctrl_o.point_bad = ctrl_i.point_bad || !copy_less_i;
              StepFlagSignature: begin
                ctrl_o.signature_bad = ctrl_i.signature_bad || !copy_less_i || !copy_nonzero_i;
              end
              StepFlagSignatureBelow: ctrl_o.signature_bad = ctrl_i.signature_bad || !copy_less_i;
              StepFlagScalar: ctrl_o.scalar_bad = !copy_less_i || !copy_nonzero_i;
              StepFlagOrder: begin
                ctrl_o.order_below_field = (ctrl_i.words_n < ctrl_i.words_p) ||
                    ((ctrl_i.words_n == ctrl_i.words_p) && copy_less_i);
              end
              default: ;
            endcase
            ctrl_o.state = StStep;
            ctrl_o.step  = ctrl_i.step + 1'b1;
          end
        end

        StStream: begin
          ctrl_o.count = ctrl_i.count + 1'b1;
          if (stream_data_i && step_i.kind == StepKindZero) begin
            ctrl_o.all_zero = ctrl_i.all_zero && chunk_zero_i;
          end
          // The bit length of h is the bound of the ladder that clears the cofactor and of the
          // cofactored compare
          if (stream_data_i && (step_i.kind == StepKindCofactor ||
                                (step_i.kind == StepKindScalar &&
                                 step_i.operand == StepOperandCofactor))) begin
            ctrl_o.cofactor_bits = cofactor_bits_i;
          end
          if (stream_last_i) begin
            ctrl_o.state = StStep;
            ctrl_o.step  = ctrl_i.step + 1'b1;
            ctrl_o.count = '0;
          end
          // A zero r or s of a signature starts the table over with a new nonce. This depends
          // only on the random words drawn.
          if (stream_last_i && step_i.flag == StepFlagRedraw && ctrl_i.all_zero && chunk_zero_i) begin
            ctrl_o.step = step_index_t'(step_i.dst);
          end
        end

        StRandom: begin
          if (random_done_i) begin
            ctrl_o.state = StStep;
            ctrl_o.step  = ctrl_i.step + 1'b1;
          end
        end

        // The scalar register finishes the higher chunks of a secret load on its own, so the
        // load ends in the wait of the blinding step
        StSecret, StStore: begin
          ctrl_o.count = ctrl_i.count + 1'b1;
          if (secret_last_i) begin
            ctrl_o.state = StBlind;
            ctrl_o.count = count_t'(1);
          end else if (store_last_i) begin
            ctrl_o.state = StStep;
            ctrl_o.step  = ctrl_i.step + 1'b1;
            ctrl_o.count = '0;
          end
        end

        // One start pulse, then a wait until the preparation is over. Busy rises in the cycle
        // after the pulse, so it is looked at from the second cycle on. A secret load ends
        // here too, with the range verdict of its scalar.
        StBlind: begin
          ctrl_o.count = count_t'(1);
          if (ctrl_i.count == count_t'(2) && !blind_busy_i) begin
            ctrl_o.state = StStep;
            ctrl_o.step  = ctrl_i.step + 1'b1;
            ctrl_o.count = '0;
            if (step_i.kind == StepKindSecret) begin
              ctrl_o.scalar_bad = scalar_invalid_i;
            end
          end else if (ctrl_i.count != '0) begin
            ctrl_o.count = count_t'(2);
          end
        end

        // Each word is read from the register file, held, and offered until taken. After the
        // last request we wait for its answer, which comes two cycles after the take.
        StKey: begin
          unique case (ctrl_i.key_phase)
            2'd0, 2'd1: ctrl_o.key_phase = ctrl_i.key_phase + 1'b1;
            2'd2: begin
              if (key_take_i && key_read_i) begin
                ctrl_o.key_phase = 2'd3;
              end else if (key_take_i) begin
                ctrl_o.key_phase = key_last_word_i ? 2'd3 : 2'd0;
                ctrl_o.count = key_last_word_i ? '0 : ctrl_i.count + 1'b1;
              end
            end
            // A read waits for each answer before it reads the next mask word and asks for
            // the next key word
            default: begin
              if (key_read_i) begin
                if (key_answer_i) begin
                  ctrl_o.key_phase = 2'd0;
                  ctrl_o.count = ctrl_i.count + 1'b1;
                  if (key_last_word_i) begin
                    ctrl_o.state = StStep;
                    ctrl_o.step  = ctrl_i.step + 1'b1;
                    ctrl_o.count = '0;
                  end
                end
              end else begin
                ctrl_o.count = ctrl_i.count + 1'b1;
                if (key_settled_i) begin
                  ctrl_o.state = StStep;
                  ctrl_o.step  = ctrl_i.step + 1'b1;
                  ctrl_o.count = '0;
                end
              end
            end
          endcase
        end

        StCall: begin
          if (call_ready_i) begin
            ctrl_o.state = StCallWait;
          end
        end

        StCallWait: begin
          if (seq_done_i) begin
            ctrl_o.state = StSettle;
            ctrl_o.count = '0;
          end
        end

        // A check closes in the cycle after the routine's done, which the sequencer raises only
        // after the routine's last compare flags are out
        StSettle: begin
          ctrl_o.count = ctrl_i.count + 1'b1;
          if (ctrl_i.count == count_t'(SettleCycles - 1)) begin
            ctrl_o.state = StStep;
            ctrl_o.step  = ctrl_i.step + 1'b1;
            ctrl_o.count = '0;
          end
        end
        StFinish: begin
          if (ctrl_i.count != '0 || finish_edge) begin
            ctrl_o.count = ctrl_i.count + 1'b1;
            ctrl_o.quiet_wait = '0;
          end else begin
            ctrl_o.quiet_wait = ctrl_i.quiet_wait + 1'b1;
          end
          if (ctrl_i.count == count_t'(ZeroizeCycles - 1)) begin
            ctrl_o.state = StDone;
            ctrl_o.count = '0;
            ctrl_o.done_status = final_status;
            ctrl_o.result_words = (final_status == StatusOk) ? result_words : '0;
          end
        end

        StDone: begin
          if (done_ready_i) begin
            ctrl_o.state  = StIdle;
            ctrl_o.killed = 1'b0;
          end
        end

        default: begin
          ctrl_o.state = StFinish;
          ctrl_o.count = '0;
        end
      endcase
    end
  end

  // Zeroize, also at job start
  assign seq_abort_o = finish_edge;
  assign mul_zeroize_o = finish_edge || (post_reset && ctrl_i.count == '0);
  assign zeroize_o = finish_edge || post_reset ||
      ((ctrl_i.state == StFinish) && (ctrl_i.count != '0)) ||
      (ctrl_i.state == StHeader && ctrl_i.count == '0);

  assign chk_clear_o = queued_start;

  always_comb begin
    done_valid_o = 1'b0;
    done_o = '0;
    if (ctrl_i.state == StDone) begin
      done_valid_o = 1'b1;
      done_o.bank = ctrl_i.bank;
      done_o.status = ctrl_i.done_status;
      done_o.result_words = ctrl_i.result_words;
    end else if (queued_report) begin
      done_valid_o  = 1'b1;
      done_o.bank   = ctrl_i.queued_bank;
      done_o.status = ctrl_i.queued_kill_status;
    end
  end

`ifndef SYNTHESIS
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o && done_o.status != StatusOk
                   |-> done_o.result_words == '0)
  else $error("result words reported for a failed job");

  // Jobs held from dispatch to the take of their done, in all and by bank
  logic [1:0] jobs_held_q;
  logic [1:0] banks_held_q;
  logic done_take;

  assign done_take = done_valid_o && done_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_held_q  <= '0;
      banks_held_q <= '0;
    end else begin
      jobs_held_q <= jobs_held_q + 2'(dispatch_take_i) - 2'(done_take);
      if (done_take) begin
        banks_held_q[done_o.bank] <= 1'b0;
      end
      if (dispatch_take_i) begin
        banks_held_q[dispatch_bank_i] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |-> jobs_held_q != '0)
  else $error("done with no dispatched job held");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_o |->
                   banks_held_q[done_o.bank])
  else $error("done for a bank without a dispatched job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_held_q <= 2'd2)
  else $error("more jobs held than a running and a queued one");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.queued_killed |-> ctrl_i.queued)
  else $error("queued kill with no queued job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.state == StDone &&
                   ctrl_i.killed |-> ctrl_i.done_status == ctrl_i.kill_status)
  else $error("killed job done without the kill's status");

  // Entropy failure in a header cycle of the job, and ENTROPY_FAIL presented for it
  logic header_entropy_q;
  logic entropy_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_entropy_q <= 1'b0;
      entropy_shown_q  <= 1'b0;
    end else if (ctrl_i.state == StIdle) begin
      header_entropy_q <= 1'b0;
      entropy_shown_q  <= 1'b0;
    end else begin
      if (ctrl_i.state == StHeader && entropy_fail_i) begin
        header_entropy_q <= 1'b1;
      end
      if (fail_valid_o && fail_status_o == StatusEntropyFail) begin
        entropy_shown_q <= 1'b1;
      end
    end
  end

  // The job word is read in the second header cycle, so a failure in the first two cycles must
  // still reach a job that turns out to be secret
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctrl_i.state == StDone &&
                   ctrl_i.secret && header_entropy_q |->
                   entropy_shown_q || ctrl_i.done_status == StatusEntropyFail)
  else $error("entropy failure in a header cycle of a secret job not reported");
`endif

endmodule
