// Step table of the secret-scalar operations on a twisted Edwards curve: point multiplication,
// ECDH, key load and key generation. It keeps every countermeasure of the prime table. ECDH and
// the key operations first multiply their public point by h on the ladder itself, with h loaded
// as a public scalar, and end with POINT_INVALID when h P is the identity. A loaded curve starts
// with Euler's criterion on a and d.
module ipk_proto_steps_secret_edwards
  import ipk_pkg::*;
#(
    parameter type step_t = ipk_pkg::step_t,
    parameter int unsigned StepBits = 5
) (
    input  job_op_e                op_i,
    input  logic                   key_in_slot_i,
    input  logic                   loaded_i,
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
  logic clear_cofactor;

  assign point_in = (op_i == OpPointMul) || (op_i == OpEcdh);
  assign key_out = (op_i == OpKeyLoad) || (op_i == OpKeyGen);
  assign clear_cofactor = (op_i != OpPointMul);

  step_t step;

  always_comb begin
    step = '0;
    step.kind = StepKindFail;
    step.flag = StepFlagNone;
    step.status = StatusOk;
    unique case (index_i)
      // Euler's criterion on a and d, for a loaded table only
      StepBits'(0): begin
        if (loaded_i) begin
          step.kind = StepKindCall;
          step.routine = RtEulerE;
          step.bound = StepBoundWindowsP;
          step.checked = 1'b1;
          step.check = '{pred: CheckEqualPair, any: 1'b0, fail_status: StatusCurveInvalid};
        end
      end

      // Input point, or G from set-up
      StepBits'(1): begin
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
      StepBits'(2): begin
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
      StepBits'(3): begin
        if (point_in) begin
          step.kind = StepKindOne;
          step.dst  = RegZ1;
        end else begin
          step.kind = StepKindMove;
          step.src  = RegOneP;
          step.dst  = RegZ1;
        end
      end
      StepBits'(4): begin
        step.flag   = point_in ? StepFlagPoint : StepFlagNone;
        step.status = StatusPointInvalid;
      end
      StepBits'(5): begin
        if (point_in) begin
          step.kind = StepKindCall;
          step.routine = RtToMontP;
        end
      end
      StepBits'(6): begin
        if (point_in) begin
          step.kind = StepKindCall;
          step.routine = RtOnCurveE;
          step.checked = 1'b1;
          step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusPointInvalid};
        end
      end

      // h into the scalar register twice: as the cofactor of the blinding, and as a public
      // scalar in share 1 (share 0 stays zero from the last clear) for the ladder that clears
      // the cofactor of the input point
      StepBits'(7): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandCofactor;
        step.dst = RegS2;
      end
      StepBits'(8): begin
        step.kind = StepKindCofactor;
        step.src  = RegS2;
      end
      StepBits'(9): begin
        if (clear_cofactor) begin
          step.kind = StepKindScalar;
          step.operand = StepOperandCofactor;
          step.src = RegS2;
          step.bank = 1'b1;
        end
      end

      // Cofactor clearing: h P on the ladder from its own lambda, then the identity test
      StepBits'(10): begin
        if (clear_cofactor) begin
          step.kind = StepKindRandom;
          step.flag = StepFlagLambda;
          step.dst  = RegZ2;
        end
      end
      StepBits'(11): begin
        if (clear_cofactor) begin
          step.kind = StepKindCall;
          step.routine = RtLadderEdwards;
          step.bound = StepBoundCofactor;
        end
      end
      StepBits'(12): begin
        if (clear_cofactor) begin
          step.kind = StepKindCall;
          step.routine = RtIdentityE;
          step.checked = 1'b1;
          step.check = '{pred: CheckNotIdentity, any: 1'b0, fail_status: StatusPointInvalid};
        end
      end

      // Scalar in two registers, s0 = k XOR m and s1 = m, with m drawn first. A drawn key
      // sits in s0 in the clear and is masked on its way out.
      StepBits'(13): begin
        step.kind  = StepKindRandom;
        step.dst   = RegS1;
        step.order = 1'b1;
      end
      StepBits'(14): begin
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

      // Blinded scalar in two shares, with the range verdict, then d into its slot
      StepBits'(15): begin
        step.kind = StepKindBlind;
      end
      StepBits'(16): begin
        step.kind  = StepKindSecret;
        step.flag  = (op_i == OpKeyGen) ? StepFlagUnmasked : StepFlagNone;
        step.src   = RegS0;
        step.dst   = RegS1;
        step.bank  = 1'b1;
        step.order = 1'b1;
      end
      StepBits'(17): begin
        step.flag   = StepFlagScalar;
        step.status = StatusScalarInvalid;
      end
      StepBits'(18): begin
        if (key_out) begin
          step.kind  = StepKindKeyWrite;
          step.flag  = (op_i == OpKeyGen) ? StepFlagUnmasked : StepFlagNone;
          step.src   = RegS0;
          step.dst   = RegS1;
          step.bank  = 1'b1;
          step.order = 1'b1;
        end
      end

      // Ladder on the blinded scalar, then the identity test
      StepBits'(19): begin
        step.kind = StepKindRandom;
        step.flag = StepFlagLambda;
        step.dst  = RegZ2;
      end
      StepBits'(20): begin
        step.kind = StepKindCall;
        step.routine = RtLadderEdwards;
        step.bound = StepBoundSlots;
      end
      StepBits'(21): begin
        step.kind = StepKindCall;
        step.routine = RtIdentityE;
        step.checked = 1'b1;
        step.check = '{pred: CheckNotIdentity, any: 1'b0, fail_status: StatusPointInvalid};
      end

      // Affine result, its check, then the stores. ECDH releases y alone, in the place of x.
      StepBits'(22): begin
        step.kind = StepKindCall;
        step.routine = RtAffineP;
        step.bound = StepBoundWindowsP;
      end
      StepBits'(23): begin
        step.kind = StepKindCall;
        step.routine = RtOnCurveE;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusFault};
      end
      StepBits'(24): begin
        step.kind = StepKindCall;
        step.routine = RtFromMontP;
      end
      StepBits'(25): begin
        if (op_i != OpEcdh) begin
          step.kind = StepKindStore;
          step.operand = StepOperandResultX;
          step.src = RegX1;
        end
      end
      StepBits'(26): begin
        step.kind = StepKindStore;
        step.operand = (op_i == OpEcdh) ? StepOperandResultX : StepOperandResultY;
        step.src = RegY1;
      end
      StepBits'(27): begin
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
