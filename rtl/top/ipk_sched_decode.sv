// Descriptor decode of the scheduler front end: the fields of a descriptor, the field
// check, and the header check of a loaded curve table. Both checks are plain logic on the
// words in hand, so the front end reads their results in the cycle the words arrive. An
// operation that does not fit the curve form is part of the field check on a ROM curve and
// is reported apart from the header rules on a loaded one, because it ranks after them.
module ipk_sched_decode
  import ipk_pkg::*;
(
    input  word_t       [7:0] desc_i,
    input  word_t             header_i,
    output job_op_e           opcode_o,
    output logic        [7:0] curve_code_o,
    output logic        [3:0] flags_o,
    output key_slot_t         slot_o,
    output axi_addr_t         operand_addr_o,
    output axi_addr_t         result_addr_o,
    output axi_addr_t         curve_addr_o,
    output logic              op_sign_verify_o,
    output logic              op_writer_o,
    output logic              slot_named_o,
    output logic              curve_loaded_o,
    output logic              fields_bad_o,
    output logic              key_policy_bad_o,
    output word_count_t       digest_words_o,
    output logic              header_binary_o,
    output word_count_t       header_wp_o,
    output word_count_t       header_wn_o,
    output logic              header_bad_o,
    output logic              header_form_bad_o
);

  localparam int unsigned MaxDigestBits = 576;

  // Descriptor fields
  job_op_e opcode;
  logic [7:0] curve_code;
  logic [7:0] flags;
  logic [7:0] slot_byte;
  logic [15:0] digest_bits;
  word_t operand_addr;
  word_t result_addr;
  word_t curve_addr;

  assign opcode = job_op_e'(desc_i[0][7:0]);
  assign curve_code = desc_i[0][15:8];
  assign flags = desc_i[0][23:16];
  assign slot_byte = desc_i[0][31:24];
  assign digest_bits = desc_i[0][47:32];
  assign operand_addr = desc_i[2];
  assign result_addr = desc_i[3];
  assign curve_addr = desc_i[4];

  // Field check
  logic op_known;
  logic op_sign_verify;
  logic op_eddsa;
  logic curve_edwards;
  logic op_slot_reader;
  logic op_writer;
  logic slot_named;
  logic curve_known;
  logic curve_loaded;
  logic fields_bad;
  logic key_policy_bad;
  word_count_t digest_words;

  always_comb begin
    op_known = desc_i[0][7:0] <= OpEddsaVerify;
    op_sign_verify = opcode == OpEcdsaSign || opcode == OpEcdsaVerify;
    op_eddsa = opcode == OpEddsaVerify;
    op_slot_reader = (opcode == OpEcdsaSign || opcode == OpEcdh) && flags[0];
    op_writer = opcode == OpKeyGen || opcode == OpKeyLoad;
    slot_named = op_slot_reader || op_writer;
    curve_known = curve_code <= CurveEd25519;
    curve_loaded = curve_code == CurveLoaded;
    curve_edwards = curve_code == CurveEd25519;
    digest_words = word_count_t'((digest_bits + 16'd63) >> 6);

    fields_bad = !op_known || !curve_known;
    fields_bad |= desc_i[0][63:48] != '0 || flags[7:4] != '0 || slot_byte[7:5] != '0;
    fields_bad |= desc_i[1][63:32] != '0 || desc_i[5] != '0 || desc_i[6] != '0 || desc_i[7] != '0;
    fields_bad |= operand_addr[63:AxiAddrBits] != '0 || operand_addr[2:0] != '0;
    fields_bad |= result_addr[63:AxiAddrBits] != '0 || result_addr[2:0] != '0;
    fields_bad |= curve_addr[63:AxiAddrBits] != '0 || curve_addr[2:0] != '0;
    if (!(opcode == OpEcdsaSign || opcode == OpEcdh)) begin
      fields_bad |= flags[0];
    end
    if (!op_eddsa) begin
      fields_bad |= flags[3];
    end
    if (op_writer) begin
      fields_bad |= flags[2:1] == '0;
    end else begin
      fields_bad |= flags[2:1] != '0;
    end
    if (!slot_named) begin
      fields_bad |= slot_byte != '0;
    end
    if (op_sign_verify) begin
      fields_bad |= digest_bits == '0 || digest_bits > 16'(MaxDigestBits);
    end else begin
      fields_bad |= digest_bits != '0;
    end
    if (!curve_loaded || opcode == OpNop) begin
      fields_bad |= curve_addr != '0;
    end
    if (opcode == OpKeyGen || opcode == OpNop) begin
      fields_bad |= operand_addr != '0;
    end
    if (opcode == OpEcdsaVerify || op_eddsa || opcode == OpNop) begin
      fields_bad |= result_addr != '0;
    end
    if (opcode == OpNop) begin
      fields_bad |= curve_code != '0;
    end

    // Operation against the form of a ROM curve
    if (!curve_loaded) begin
      fields_bad |= curve_edwards ? op_sign_verify : op_eddsa;
    end

    key_policy_bad = curve_loaded && slot_named;
  end

  // Loaded curve header check
  word_t header;
  logic [3:0] header_field;
  logic header_binary;
  logic header_edwards;
  logic header_penta;
  word_count_t header_wp;
  word_count_t header_wn;
  logic [11:0] header_m;
  logic [11:0] header_k1;
  logic [11:0] header_k2;
  logic [11:0] header_k3;
  logic header_bad;

  assign header = header_i;
  assign header_field = header[3:0];
  assign header_binary = header_field == 4'd1;
  assign header_edwards = header_field == 4'd2;
  assign header_penta = header[4];
  assign header_wp = header[11:8];
  assign header_wn = header[15:12];
  assign header_m = header[27:16];
  assign header_k1 = header[39:28];
  assign header_k2 = header[51:40];
  assign header_k3 = header[63:52];

  always_comb begin
    header_bad = header_field > 4'd2 || header[7:5] != '0;
    header_bad |= header_wp < 4'd2 || header_wp > 4'd9 || header_wn < 4'd2 || header_wn > 4'd9;
    if (header_binary) begin
      header_bad |= header_m < 12'd128 || header_m > 12'd576;
      header_bad |= 12'(header_wp) != ((header_m + 12'd63) >> 6);
      header_bad |= header_k3 == '0 || header_k3 >= header_m;
      if (header_penta) begin
        header_bad |= header_k2 >= header_k3 || header_k1 >= header_k2 || header_k1 == '0;
      end else begin
        header_bad |= header_k1 != '0 || header_k2 != '0;
      end
    end else begin
      header_bad |= header_penta || header_m != '0 || header_k1 != '0 || header_k2 != '0 ||
          header_k3 != '0;
    end
  end

  assign opcode_o = opcode;
  assign curve_code_o = curve_code;
  assign flags_o = flags[3:0];
  assign slot_o = slot_byte[KeySlotBits-1:0];
  assign operand_addr_o = operand_addr[AxiAddrBits-1:0];
  assign result_addr_o = result_addr[AxiAddrBits-1:0];
  assign curve_addr_o = curve_addr[AxiAddrBits-1:0];
  assign op_sign_verify_o = op_sign_verify;
  assign op_writer_o = op_writer;
  assign slot_named_o = slot_named;
  assign curve_loaded_o = curve_loaded;
  assign fields_bad_o = fields_bad;
  assign key_policy_bad_o = key_policy_bad;
  assign digest_words_o = digest_words;
  assign header_binary_o = header_binary;
  assign header_wp_o = header_wp;
  assign header_wn_o = header_wn;
  assign header_bad_o = header_bad;
  assign header_form_bad_o = header_edwards ? op_sign_verify : op_eddsa;

  logic unused_fields;
  assign unused_fields = ^{op_known, curve_known, op_slot_reader, header_penta, header_m, header_k1,
                           header_k2, header_k3};

endmodule
