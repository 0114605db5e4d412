// Step table of the secret-scalar operations on a prime curve: point multiplication, ECDH,
// key load and key generation. All four share one list of the same length. The point comes
// from the operand area or is G, the scalar is copied and range-checked or drawn, and then the
// ladder, the affine conversion, the result check and the stores follow.
module ipk_proto_steps_secret_prime
  import ipk_pkg::*;
#(
    parameter type step_t = ipk_pkg::step_t,
    parameter int unsigned StepBits = 5
) (
    input  job_op_e                op_i,
    input  logic                   key_in_slot_i,
    input  logic    [StepBits-1:0] index_i,
    output step_t                  step_o
);

  // Register allocation of the microcode
  localparam rf_addr_t RegOneP = 5'd0;
  localparam rf_addr_t RegX1 = 5'd6;
  localparam rf_addr_t RegY1 = 5'd7;
  localparam rf_addr_t RegZ1 = 5'd8;
  localparam rf_addr_t RegZ2 = 5'd11;
  localparam rf_addr_t RegS0 = 5'd28;
  localparam rf_addr_t RegS1 = 5'd29;
  localparam rf_addr_t RegS2 = 5'd30;
  localparam rf_addr_t RegS3 = 5'd31;

  logic point_in;
  logic key_out;

  assign point_in = (op_i == OpPointMul) || (op_i == OpEcdh);
  assign key_out  = (op_i == OpKeyLoad) || (op_i == OpKeyGen);

  step_t step;

  always_comb begin
    step = '0;
    step.kind = StepKindFail;
    step.flag = StepFlagNone;
    step.status = StatusOk;
    unique case (index_i)
      // Input point, or G from set-up
      StepBits'(0): begin
        if (point_in) begin
          step.kind = StepKindCopy;
          step.operand = StepOperandPointX;
          step.flag = StepFlagPoint;
          step.dst = RegX1;
        end else begin
          step.kind = StepKindMove;
          step.src  = RegZ2;
          step.dst  = RegX1;
        end
      end
      StepBits'(1): begin
        if (point_in) begin
          step.kind = StepKindCopy;
          step.operand = StepOperandPointY;
          step.flag = StepFlagPoint;
          step.dst = RegY1;
        end else begin
          step.kind = StepKindMove;
          step.src  = RegS3;
          step.dst  = RegY1;
        end
      end
      StepBits'(2): begin
        if (point_in) begin
          step.kind = StepKindOne;
          step.dst  = RegZ1;
        end else begin
          step.kind = StepKindMove;
          step.src  = RegOneP;
          step.dst  = RegZ1;
        end
      end
      StepBits'(3): begin
        step.flag   = point_in ? StepFlagPoint : StepFlagNone;
        step.status = StatusPointInvalid;
      end
      StepBits'(4): begin
        if (point_in) begin
          step.kind = StepKindCall;
          step.routine = RtToMontP;
        end
      end
      StepBits'(5): begin
        if (point_in) begin
          step.kind = StepKindCall;
          step.routine = RtOnCurveP;
          step.checked = 1'b1;
          step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusPointInvalid};
        end
      end

      // Scalar in two registers, s0 = k XOR m and s1 = m, with m drawn first. A drawn key
      // is the exception: the sampler must see d itself, so s0 holds d in the clear, and the
      // secret load and the slot write mask it with s1 on their way out.
      StepBits'(6): begin
        step.kind  = StepKindRandom;
        step.dst   = RegS1;
        step.order = 1'b1;
      end
      StepBits'(7): begin
        step.dst   = RegS0;
        step.order = 1'b1;
        if (op_i == OpKeyGen) begin
          step.kind = StepKindRandom;
          step.flag = StepFlagScalar;
        end else if (key_in_slot_i) begin
          step.kind = StepKindKeyRead;
          step.src  = RegS1;
          step.bank = 1'b1;
        end else begin
          step.kind = StepKindCopy;
          step.operand = point_in ? StepOperandScalarAfterPoint : StepOperandScalarFirst;
          step.src = RegS1;
          step.bank = 1'b1;
        end
      end

      // Blinded scalar in two shares, then lambda and the ladder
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
        step.kind = StepKindBlind;
      end
      StepBits'(11): begin
        step.kind  = StepKindSecret;
        step.flag  = (op_i == OpKeyGen) ? StepFlagUnmasked : StepFlagNone;
        step.src   = RegS0;
        step.dst   = RegS1;
        step.bank  = 1'b1;
        step.order = 1'b1;
      end

      // Range verdict of the secret load, then d into its slot
      StepBits'(12): begin
        step.flag   = StepFlagScalar;
        step.status = StatusScalarInvalid;
      end
      StepBits'(13): begin
        if (key_out) begin
          step.kind  = StepKindKeyWrite;
          step.flag  = (op_i == OpKeyGen) ? StepFlagUnmasked : StepFlagNone;
          step.src   = RegS0;
          step.dst   = RegS1;
          step.bank  = 1'b1;
          step.order = 1'b1;
        end
      end
      StepBits'(14): begin
        step.kind = StepKindRandom;
        step.flag = StepFlagLambda;
        step.dst  = RegZ1;
      end
      StepBits'(15): begin
        step.kind = StepKindCall;
        step.routine = RtLadderPrime;
        step.bound = StepBoundSlots;
      end
      StepBits'(16): begin
        step.kind = StepKindZero;
        step.src = RegZ1;
        step.status = StatusPointInvalid;
      end
      StepBits'(17): begin
        step.kind = StepKindCall;
        step.routine = RtAffineP;
        step.bound = StepBoundWindowsP;
      end

      // Result check, then the stores
      StepBits'(18): begin
        step.kind = StepKindCall;
        step.routine = RtOnCurveP;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusFault};
      end
      StepBits'(19): begin
        step.kind = StepKindCall;
        step.routine = RtFromMontP;
      end
      StepBits'(20): begin
        step.kind = StepKindStore;
        step.operand = StepOperandResultX;
        step.src = RegX1;
      end
      StepBits'(21): begin
        if (op_i != OpEcdh) begin
          step.kind = StepKindStore;
          step.operand = StepOperandResultY;
          step.src = RegY1;
        end
      end
      StepBits'(22): begin
        if (key_out) begin
          step.kind = StepKindKeyCommit;
        end
      end
      default: begin
        step.kind = StepKindEnd;
      end
    endcase
  end

  assign step_o = step;

endmodule
