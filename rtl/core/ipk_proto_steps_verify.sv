// Step table of ECDSA verification on a prime curve. Q is range-checked while it is copied in
// and checked on the curve, then the scalars, the joint multiplication, the infinity test, the
// result check and the compare follow. The compare is projective, or affine when p is 5 n or
// more.
module ipk_proto_steps_verify
  import ipk_pkg::*;
#(
    parameter type step_t = ipk_pkg::step_t,
    parameter int unsigned StepBits = 5
) (
    input  logic                 affine_i,
    input  logic  [StepBits-1:0] index_i,
    output step_t                step_o
);

  // Register allocation of the microcode
  localparam rf_addr_t RegX1 = 5'd6;
  localparam rf_addr_t RegY1 = 5'd7;
  localparam rf_addr_t RegZ1 = 5'd8;
  localparam rf_addr_t RegX2 = 5'd9;
  localparam rf_addr_t RegY2 = 5'd10;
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

  // Verification
  always_comb begin
    step = '0;
    step.kind = StepKindEnd;
    step.status = StatusOk;
    unique case (index_i)
      StepBits'(0): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandDigest;
        step.dst = RegS0;
      end
      StepBits'(1): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandR;
        step.flag = StepFlagSignature;
        step.dst = RegS1;
      end
      StepBits'(2): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandS;
        step.flag = StepFlagSignature;
        step.dst = RegS2;
      end
      StepBits'(3): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandQx;
        step.flag = StepFlagPoint;
        step.dst = RegX1;
      end
      StepBits'(4): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandQy;
        step.flag = StepFlagPoint;
        step.dst = RegY1;
      end
      StepBits'(5): begin
        step.kind = StepKindOne;
        step.dst  = RegZ1;
      end
      StepBits'(6): begin
        step.kind   = StepKindFail;
        step.flag   = StepFlagPoint;
        step.status = StatusPointInvalid;
      end
      StepBits'(7): begin
        step.kind = StepKindCall;
        step.routine = RtToMontP;
      end
      StepBits'(8): begin
        step.kind = StepKindCall;
        step.routine = RtOnCurveP;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusPointInvalid};
      end
      StepBits'(9): begin
        step.kind = StepKindMove;
        step.src  = RegX1;
        step.dst  = RegX2;
      end
      StepBits'(10): begin
        step.kind = StepKindMove;
        step.src  = RegY1;
        step.dst  = RegY2;
      end
      StepBits'(11): begin
        step.kind   = StepKindFail;
        step.flag   = StepFlagSignature;
        step.status = StatusSigInvalid;
      end
      StepBits'(12): begin
        step.kind = StepKindCall;
        step.routine = RtVerifyScalars;
        step.bound = StepBoundWindowsN;
      end
      StepBits'(13): begin
        step.kind  = StepKindScalar;
        step.src   = RegS0;
        step.order = 1'b1;
        step.bank  = 1'b0;
      end
      StepBits'(14): begin
        step.kind  = StepKindScalar;
        step.src   = RegS1;
        step.order = 1'b1;
        step.bank  = 1'b1;
      end
      StepBits'(15): begin
        step.kind = StepKindMove;
        step.src  = RegX2;
        step.dst  = RegQx;
      end
      StepBits'(16): begin
        step.kind = StepKindMove;
        step.src  = RegY2;
        step.dst  = RegQy;
      end
      StepBits'(17): begin
        step.kind = StepKindMove;
        step.src  = RegZ2;
        step.dst  = RegGx;
      end
      StepBits'(18): begin
        step.kind = StepKindMove;
        step.src  = RegS3;
        step.dst  = RegGy;
      end
      StepBits'(19): begin
        step.kind = StepKindCall;
        step.routine = RtJointMul;
        step.bound = StepBoundBitsN;
      end
      StepBits'(20): begin
        step.kind = StepKindZero;
        step.src = RegZ1;
        step.status = StatusSigInvalid;
      end
      StepBits'(21): begin
        step.kind = StepKindCall;
        step.routine = RtOnCurveP;
        step.checked = 1'b1;
        step.check = '{pred: CheckEqual, any: 1'b0, fail_status: StatusFault};
      end
      StepBits'(22): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandR;
        step.dst = RegS1;
      end
      StepBits'(23): begin
        step.kind = StepKindCopy;
        step.operand = StepOperandN;
        step.flag = StepFlagOrder;
        step.dst = RegS2;
      end
      StepBits'(24): begin
        step.kind = StepKindCall;
        step.routine = affine_i ? RtCompareXA : RtCompareX;
        step.bound = affine_i ? StepBoundWindowsP : StepBoundCompare;
        step.checked = 1'b1;
        step.check = '{pred: CheckCompare, any: 1'b0, fail_status: StatusSigInvalid};
      end
      default: begin
        step.kind = StepKindEnd;
      end
    endcase
  end

  assign step_o = step;

endmodule
