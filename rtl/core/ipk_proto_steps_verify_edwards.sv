// Step table of EdDSA verification on a twisted Edwards curve. The checks run in the order of
// the interface: A in range and on the curve, S and k below n, R in range and on the curve.
// The joint multiplication gives S G - k A, which is checked on the curve and compared with R,
// either directly or, for the cofactored equation, as h (S G - k A - R) against the identity.
module ipk_proto_steps_verify_edwards
  import ipk_pkg::*;
#(
    parameter type step_t = ipk_pkg::step_t,
    parameter int unsigned StepBits = 5
) (
    input  logic                 loaded_i,
    input  logic                 cofactored_i,
    input  logic  [StepBits-1:0] index_i,
    output step_t                step_o
);

  // Register allocation of the microcode
  localparam rf_addr_t RegX1 = 5'd6;
  localparam rf_addr_t RegY1 = 5'd7;
  localparam rf_addr_t RegZ1 = 5'd8;
  localparam rf_addr_t RegZ2 = 5'd11;
  localparam rf_addr_t RegGx = 5'd18;
  localparam rf_addr_t RegGy = 5'd19;
  localparam rf_addr_t RegQx = 5'd20;
  localparam rf_addr_t RegQy = 5'd21;
  localparam rf_addr_t RegS0 = 5'd28;
  localparam rf_addr_t RegS1 = 5'd29;
  localparam rf_addr_t RegS2 = 5'd30;
  localparam rf_addr_t RegS3 = 5'd31;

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

      // Public key A, then into qx and qy
      StepBits'(1): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandEdwardsAx;
        step.flag = StepFlagPoint;
        step.dst = RegX1;
      end
      StepBits'(2): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandEdwardsAy;
        step.flag = StepFlagPoint;
        step.dst = RegY1;
      end
      StepBits'(3): begin
        step.kind = StepKindOne;
        step.dst  = RegZ1;
      end
      StepBits'(4): begin
        step.flag   = StepFlagPoint;
        step.status = StatusPointInvalid;
      end
      StepBits'(5): begin
        step.kind = StepKindCall;
        step.routine = RtToMontP;
      end
      StepBits'(6): begin
        step.kind = StepKindCall;
        step.routine = RtOnCurveE;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusPointInvalid};
      end
      StepBits'(7): begin
        step.kind = StepKindMove;
        step.src  = RegX1;
        step.dst  = RegQx;
      end
      StepBits'(8): begin
        step.kind = StepKindMove;
        step.src  = RegY1;
        step.dst  = RegQy;
      end

      // k and S below n, then u1 = S and u2 = k in the scalar register
      StepBits'(9): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandScalarFirst;
        step.flag = StepFlagSignatureBelow;
        step.dst = RegS0;
      end
      StepBits'(10): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandEdwardsS;
        step.flag = StepFlagSignatureBelow;
        step.dst = RegS1;
      end
      StepBits'(11): begin
        step.flag   = StepFlagSignature;
        step.status = StatusSigInvalid;
      end
      StepBits'(12): begin
        step.kind  = StepKindScalar;
        step.src   = RegS1;
        step.order = 1'b1;
        step.bank  = 1'b0;
      end
      StepBits'(13): begin
        step.kind  = StepKindScalar;
        step.src   = RegS0;
        step.order = 1'b1;
        step.bank  = 1'b1;
      end

      // R in range and on the curve, then into s0 and s1
      StepBits'(14): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandEdwardsRx;
        step.flag = StepFlagSignatureBelow;
        step.dst = RegX1;
      end
      StepBits'(15): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandEdwardsRy;
        step.flag = StepFlagSignatureBelow;
        step.dst = RegY1;
      end
      StepBits'(16): begin
        step.kind = StepKindOne;
        step.dst  = RegZ1;
      end
      StepBits'(17): begin
        step.flag   = StepFlagSignature;
        step.status = StatusSigInvalid;
      end
      StepBits'(18): begin
        step.kind = StepKindCall;
        step.routine = RtToMontP;
      end
      StepBits'(19): begin
        step.kind = StepKindCall;
        step.routine = RtOnCurveE;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusSigInvalid};
      end
      StepBits'(20): begin
        step.kind = StepKindMove;
        step.src  = RegX1;
        step.dst  = RegS0;
      end
      StepBits'(21): begin
        step.kind = StepKindMove;
        step.src  = RegY1;
        step.dst  = RegS1;
      end

      // G from where set-up parked it, then S G - k A and its check
      StepBits'(22): begin
        step.kind = StepKindMove;
        step.src  = RegZ2;
        step.dst  = RegGx;
      end
      StepBits'(23): begin
        step.kind = StepKindMove;
        step.src  = RegS3;
        step.dst  = RegGy;
      end
      StepBits'(24): begin
        step.kind = StepKindCall;
        step.routine = RtJointMulE;
        step.bound = StepBoundBitsN;
      end
      StepBits'(25): begin
        step.kind = StepKindCall;
        step.routine = RtOnCurveE;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusFault};
      end

      // The cofactored equation takes h as the public u1 with u2 = 0
      StepBits'(26): begin
        if (cofactored_i) begin
          step.kind = StepKindCopy;
          step.operand = StepOperandCofactor;
          step.dst = RegS2;
        end
      end
      StepBits'(27): begin
        if (cofactored_i) begin
          step.kind = StepKindScalar;
          step.operand = StepOperandCofactor;
          step.src = RegS2;
          step.bank = 1'b0;
        end
      end
      StepBits'(28): begin
        if (cofactored_i) begin
          step.kind = StepKindScalar;
          step.operand = StepOperandCofactor;
          step.flag = StepFlagClear;
          step.src = RegS2;
          step.bank = 1'b1;
        end
      end
      StepBits'(29): begin
        step.kind = StepKindCall;
        step.routine = RtCompareE;
        step.bound = StepBoundCofactor;
        step.checked = 1'b1;
        step.check = '{
            pred: cofactored_i ? CheckIdentity : CheckEqualPair,
            any: 1'b0,
            fail_status: StatusSigInvalid
        };
      end
      default: begin
        step.kind = StepKindEnd;
      end
    endcase
  end

  assign step_o = step;

endmodule
