// Step table of ECDSA signing, prime or binary. d is range-checked first, then the nonce k and
// the mask beta are drawn, R = k G runs on the blinded ladder from a random lambda, and r and
// s come from the masked mod-n routines. A zero r or s sends the table back to its first step,
// so the job draws a new nonce. G and x(R) are converted on a prime field and in carry-less
// Montgomery mode.
module ipk_proto_steps_sign
  import ipk_pkg::*;
#(
    parameter type step_t = ipk_pkg::step_t,
    parameter int unsigned StepBits = 5
) (
    input  logic                 binary_i,
    input  logic                 montgomery_i,
    input  logic                 key_in_slot_i,
    input  logic  [StepBits-1:0] index_i,
    output step_t                step_o
);

  // Register allocation of the microcode
  localparam rf_addr_t RegX1 = 5'd6;
  localparam rf_addr_t RegY1 = 5'd7;
  localparam rf_addr_t RegZ1 = 5'd8;
  localparam rf_addr_t RegX2 = 5'd9;
  localparam rf_addr_t RegS0 = 5'd28;
  localparam rf_addr_t RegS1 = 5'd29;
  localparam rf_addr_t RegS2 = 5'd30;
  localparam rf_addr_t RegS3 = 5'd31;

  // A redraw starts over at step 0, which is also where the target field points
  localparam rf_addr_t RedrawStep = 5'd0;

  logic convert;
  assign convert = !binary_i || montgomery_i;

  step_t step;

  always_comb begin
    step = '0;
    step.kind = StepKindFail;
    step.flag = StepFlagNone;
    step.status = StatusOk;
    unique case (index_i)
      // G from the staged table, because a redraw finds the set-up copy overwritten. d is
      // checked, or read from its slot so that a refused slot ends the job at once, before
      // anything is drawn
      StepBits'(0): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandGx;
        step.dst = RegX1;
      end
      StepBits'(1): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandGy;
        step.dst = RegY1;
      end
      StepBits'(2): begin
        step.kind = StepKindOne;
        step.dst  = RegZ1;
      end
      StepBits'(3): begin
        if (convert) begin
          step.kind = StepKindCall;
          step.routine = RtToMontP;
        end
      end
      StepBits'(4): begin
        step.dst = RegS3;
        if (key_in_slot_i) begin
          step.kind  = StepKindKeyRead;
          step.order = 1'b1;
        end else begin
          step.kind = StepKindCopy;
          step.operand = StepOperandR;
          step.flag = StepFlagScalar;
        end
      end
      StepBits'(5): begin
        step.flag   = StepFlagScalar;
        step.status = StatusScalarInvalid;
      end

      // Nonce k and mask beta, each in [1, n - 1]
      StepBits'(6): begin
        step.kind  = StepKindRandom;
        step.flag  = StepFlagScalar;
        step.dst   = RegS0;
        step.order = 1'b1;
      end
      StepBits'(7): begin
        step.kind  = StepKindRandom;
        step.flag  = StepFlagScalar;
        step.dst   = RegS1;
        step.order = 1'b1;
      end

      // k + t h n in two shares, lambda, and the ladder. RtSignS needs k itself in s0, so the
      // mask m of the secret load goes into s2 once h has left it, and the load takes k XOR m
      // and m with the XOR formed on its way into the scalar register.
      StepBits'(8): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandCofactor;
        step.dst = RegS2;
      end
      StepBits'(9): begin
        step.kind = StepKindCofactor;
        step.src  = RegS2;
      end
      StepBits'(10): begin
        step.kind  = StepKindRandom;
        step.dst   = RegS2;
        step.order = 1'b1;
      end
      StepBits'(11): begin
        step.kind = StepKindBlind;
      end
      StepBits'(12): begin
        step.kind  = StepKindSecret;
        step.flag  = StepFlagUnmasked;
        step.src   = RegS0;
        step.dst   = RegS2;
        step.bank  = 1'b1;
        step.order = 1'b1;
      end
      StepBits'(13): begin
        step.kind = StepKindRandom;
        step.flag = StepFlagLambda;
        step.dst  = RegZ1;
      end
      StepBits'(14): begin
        step.kind = StepKindCall;
        step.routine = binary_i ? RtLadderBinary : RtLadderPrime;
        step.bound = StepBoundSlots;
      end

      // Affine R, checked on the curve, and x(R) in plain form in x1
      StepBits'(15): begin
        step.kind = StepKindCall;
        step.routine = binary_i ? RtYRecovery : RtAffineP;
        step.bound = StepBoundWindowsP;
      end
      StepBits'(16): begin
        step.kind = StepKindCall;
        step.routine = binary_i ? RtOnCurveB : RtOnCurveP;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusFault};
      end
      StepBits'(17): begin
        if (convert) begin
          step.kind = StepKindCall;
          step.routine = RtFromMontP;
        end
      end

      // r, then e and d for s
      StepBits'(18): begin
        step.kind = StepKindCall;
        step.routine = RtSignR;
      end
      StepBits'(19): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandDigest;
        step.dst = RegS2;
      end
      StepBits'(20): begin
        step.dst   = RegS3;
        step.order = 1'b1;
        if (key_in_slot_i) begin
          step.kind = StepKindKeyRead;
        end else begin
          step.kind = StepKindCopy;
          step.operand = StepOperandR;
        end
      end
      StepBits'(21): begin
        step.kind = StepKindCall;
        step.routine = RtSignS;
        step.bound = StepBoundWindowsN;
      end

      // A zero r or s draws a new nonce
      StepBits'(22): begin
        step.kind  = StepKindZero;
        step.flag  = StepFlagRedraw;
        step.src   = RegX2;
        step.dst   = RedrawStep;
        step.order = 1'b1;
      end
      StepBits'(23): begin
        step.kind  = StepKindZero;
        step.flag  = StepFlagRedraw;
        step.src   = RegS0;
        step.dst   = RedrawStep;
        step.order = 1'b1;
      end

      // Signature
      StepBits'(24): begin
        step.kind = StepKindStore;
        step.operand = StepOperandResultX;
        step.src = RegX2;
        step.order = 1'b1;
      end
      StepBits'(25): begin
        step.kind = StepKindStore;
        step.operand = StepOperandResultS;
        step.src = RegS0;
        step.order = 1'b1;
      end
      default: begin
        step.kind = StepKindEnd;
      end
    endcase
  end

  assign step_o = step;

endmodule
