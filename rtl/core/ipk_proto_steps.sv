// Step tables of ipk_proto, one module per operation family. The table is chosen by the
// operation and the curve alone, and supported_o tells the controller whether the pair runs
// on this core at all. An unsupported pair reads as a table that ends at once. The ECDSA
// operations need a short-Weierstrass curve and EdDSA verification a twisted Edwards one.
module ipk_proto_steps
  import ipk_pkg::*;
#(
    parameter type step_t = ipk_pkg::step_t,
    parameter int unsigned StepBits = 5
) (
    input  job_op_e                    op_i,
    input  curve_id_e                  curve_i,
    input  logic                       key_in_slot_i,
    input  field_mode_e                field_i,
    input  logic                       edwards_i,
    input  logic                       cofactored_i,
    input  logic        [         2:0] compare_bound_i,
    input  logic        [StepBits-1:0] index_i,
    output step_t                      step_o,
    output logic                       supported_o
);

  // A loaded prime curve with p of 5 n or more compares through the affine x, because its
  // projective compare would need a loop bound past the seven that set-up counts
  logic compare_affine;
  assign compare_affine = (curve_i == CurveLoaded) && (compare_bound_i >= 3'd5);

  // Operation families
  step_t step_verify;

  ipk_proto_steps_verify #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_verify (
      .affine_i(compare_affine),
      .index_i (index_i),
      .step_o  (step_verify)
  );

  step_t step_verify_binary;

  ipk_proto_steps_verify_binary #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_verify_binary (
      .field_i(field_i),
      .index_i(index_i),
      .step_o (step_verify_binary)
  );

  // Loaded curves run the tables of their field type and form
  logic loaded;
  logic prime_rom;
  logic binary_rom;
  logic prime_curve;
  logic binary_curve;
  logic edwards_curve;
  assign loaded = (curve_i == CurveLoaded);
  assign prime_rom = (curve_i == CurveP256) || (curve_i == CurveP224);
  assign binary_rom = (curve_i == CurveB233) || (curve_i == CurveB283);
  assign prime_curve = !edwards_i && (prime_rom || (loaded && field_i == FieldPrime));
  assign binary_curve = !edwards_i && (binary_rom || (loaded && field_i != FieldPrime));
  assign edwards_curve = edwards_i && (curve_i == CurveEd25519 || (loaded && field_i == FieldPrime));

  logic montgomery;
  assign montgomery = (field_i == FieldBinaryMont);

  step_t step_sign;

  ipk_proto_steps_sign #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_sign (
      .binary_i     (binary_curve),
      .montgomery_i (montgomery),
      .key_in_slot_i(key_in_slot_i),
      .index_i      (index_i),
      .step_o       (step_sign)
  );

  step_t step_secret_prime;

  ipk_proto_steps_secret_prime #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_secret_prime (
      .op_i         (op_i),
      .key_in_slot_i(key_in_slot_i),
      .index_i      (index_i),
      .step_o       (step_secret_prime)
  );

  step_t step_secret_binary;

  ipk_proto_steps_secret_binary #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_secret_binary (
      .op_i         (op_i),
      .key_in_slot_i(key_in_slot_i),
      .field_i      (field_i),
      .index_i      (index_i),
      .step_o       (step_secret_binary)
  );

  step_t step_secret_edwards;

  ipk_proto_steps_secret_edwards #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_secret_edwards (
      .op_i         (op_i),
      .key_in_slot_i(key_in_slot_i),
      .loaded_i     (loaded),
      .index_i      (index_i),
      .step_o       (step_secret_edwards)
  );

  step_t step_verify_edwards;

  ipk_proto_steps_verify_edwards #(
      .step_t  (step_t),
      .StepBits(StepBits)
  ) u_verify_edwards (
      .loaded_i    (loaded),
      .cofactored_i(cofactored_i),
      .index_i     (index_i),
      .step_o      (step_verify_edwards)
  );

  always_comb begin
    step_o = '0;
    step_o.kind = StepKindEnd;
    supported_o = 1'b0;
    unique case (op_i)
      OpEcdsaVerify: begin
        if (prime_curve) begin
          step_o = step_verify;
          supported_o = 1'b1;
        end else if (binary_curve) begin
          step_o = step_verify_binary;
          supported_o = 1'b1;
        end
      end
      OpEcdsaSign: begin
        if (prime_curve || binary_curve) begin
          step_o = step_sign;
          supported_o = 1'b1;
        end
      end
      OpEddsaVerify: begin
        if (edwards_curve) begin
          step_o = step_verify_edwards;
          supported_o = 1'b1;
        end
      end
      OpPointMul, OpEcdh, OpKeyLoad, OpKeyGen: begin
        if (edwards_curve) begin
          step_o = step_secret_edwards;
          supported_o = 1'b1;
        end else if (prime_curve) begin
          step_o = step_secret_prime;
          supported_o = 1'b1;
        end else if (binary_curve) begin
          step_o = step_secret_binary;
          supported_o = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

endmodule
