// Curve set-up harness: set-up sequencer, curve ROM, multiplier and ALU set-up, scalar register
module tb_setup
  import ipk_pkg::*;
  import ipk_mul_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input  logic              start_i,
    input  logic              abort_i,
    input  curve_id_e         curve_i,
    input  word_count_t       words_p_i,
    input  word_count_t       words_n_i,
    input  word_t             header_i,
    input  word_t             seed_i,
    output logic              done_o,
    output logic              mismatch_o,
    output logic              invalid_o,
    output logic              a_minus_3_o,
    output logic        [2:0] compare_bound_o,
    output degree_t           bits_p_o,
    output degree_t           bits_n_o,
    output logic              parity_error_o,
    output logic        [1:0] field_mode_o,

    // Staged table, one bank
    input logic        table_write_i,
    input stage_addr_t table_addr_i,
    input word_t       table_data_i,

    // Set-up reads of the staged table
    output logic        table_read_o,
    output stage_addr_t table_read_addr_o,

    // Register file read-back and clear
    input  logic        rf_clear_i,
    input  rf_addr_t    rf_addr_i,
    input  word_count_t rf_word_i,
    output word_t       rf_word_o,

    // Multiplier set-up results
    input  word_count_t elem_word_i,
    output word_t       field_modulus_o,
    output word_t       order_modulus_o,
    output word_t       field_inverse_o,
    output word_t       order_inverse_o,
    output word_t       poly_inverse_o,
    output logic        mul_busy_o,
    output logic        mul_edwards_o,
    output logic        seed_seen_o,
    output word_t       seed_o,

    // ALU set-up results
    input  logic    [1:0] term_i,
    output degree_t       alu_shift_o,
    output degree_t       alu_term_o,
    output logic    [3:0] alu_term_enable_o,
    output logic          alu_binary_o,
    output logic          alu_fast_o,
    output logic          alu_configured_o,
    output logic    [9:0] alu_low_bits_o,

    // Exponent windows of the scalar register
    input  scalar_req_t scalar_req_i,
    output scalar_rsp_t scalar_rsp_o
);

  // Staging bank
  word_t bank[StageBankWords];
  logic ram_valid;
  stage_addr_t ram_addr;
  word_t ram_rdata;

  always_ff @(posedge clk_i) begin
    if (table_write_i) begin
      bank[table_addr_i] <= table_data_i;
    end
    if (ram_valid) begin
      ram_rdata <= bank[ram_addr];
    end
  end

  assign table_read_o = ram_valid;
  assign table_read_addr_o = ram_addr;

  // Curve ROM
  curve_item_e rom_item;
  word_count_t rom_word;
  word_t rom_word_data;
  curve_mode_t rom_mode;
  word_t rom_header;
  logic rom_valid;

  ipk_curve_rom u_rom (
      .curve_i (curve_i),
      .item_i  (rom_item),
      .word_i  (rom_word),
      .word_o  (rom_word_data),
      .mode_o  (rom_mode),
      .header_o(rom_header),
      .valid_o (rom_valid)
  );

  // Set-up sequencer
  logic cfg_valid;
  cfg_wr_t cfg;
  logic mul_busy;
  logic alu_busy;
  logic rf_wr_valid;
  rf_wr_t rf_wr;
  field_mode_e setup_field_mode;

  ipk_proto_setup u_setup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_i),
      .abort_i        (abort_i),
      .words_p_i      (words_p_i),
      .words_n_i      (words_n_i),
      .mode_i         (rom_mode),
      .loaded_i       (curve_i == CurveLoaded),
      .header_i       (header_i),
      .seed_i         (seed_i),
      .done_o         (done_o),
      .mismatch_o     (mismatch_o),
      .invalid_o      (invalid_o),
      .field_mode_o   (setup_field_mode),
      .a_minus_3_o    (a_minus_3_o),
      .compare_bound_o(compare_bound_o),
      .bits_p_o       (bits_p_o),
      .bits_n_o       (bits_n_o),
      .parity_error_o (parity_error_o),
      .ram_valid_o    (ram_valid),
      .ram_addr_o     (ram_addr),
      .ram_rdata_i    (ram_rdata),
      .rom_item_o     (rom_item),
      .rom_word_o     (rom_word),
      .rom_word_i     (rom_word_data),
      .rf_wr_valid_o  (rf_wr_valid),
      .rf_wr_o        (rf_wr),
      .cfg_valid_o    (cfg_valid),
      .cfg_o          (cfg),
      .mul_cfg_busy_i (mul_busy),
      .alu_cfg_busy_i (alu_busy)
  );

  assign field_mode_o = setup_field_mode;

  // Register file
  word_t rf[32][MaxWords];

  always_ff @(posedge clk_i) begin
    if (rf_clear_i) begin
      for (int r = 0; r < 32; r++) begin
        for (int w = 0; w < MaxWords; w++) begin
          rf[r][w] <= '0;
        end
      end
    end else if (rf_wr_valid) begin
      for (int e = 0; e < ChunkWords; e++) begin
        if (rf_wr.word_enable[e] && 32'(rf_wr.chunk) * ChunkWords + e < MaxWords) begin
          rf[rf_wr.addr][32'(rf_wr.chunk)*ChunkWords+e] <= rf_wr.data[e*WordBits+:WordBits];
        end
      end
    end
  end

  assign rf_word_o = rf[rf_addr_i][rf_word_i];

  // Multiplier set-up
  curve_mode_t mul_mode;
  elem_t field_modulus;
  elem_t order_modulus;
  derived_t derived;
  logic seed_valid;
  word_t seed_word;

  ipk_mul_setup u_mul_setup (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
      .busy_o         (mul_busy),
      .mode_o         (mul_mode),
      .field_modulus_o(field_modulus),
      .order_modulus_o(order_modulus),
      .derived_o      (derived),
      .seed_valid_o   (seed_valid),
      .seed_o         (seed_word)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_seen_o <= 1'b0;
      seed_o <= '0;
    end else if (start_i) begin
      seed_seen_o <= 1'b0;
    end else if (seed_valid) begin
      seed_seen_o <= 1'b1;
      seed_o <= seed_word;
    end
  end

  assign field_modulus_o = field_modulus[elem_word_i*WordBits+:WordBits];
  assign order_modulus_o = order_modulus[elem_word_i*WordBits+:WordBits];
  assign field_inverse_o = derived.field_inverse;
  assign order_inverse_o = derived.order_inverse;
  assign poly_inverse_o = derived.poly_inverse;
  assign mul_busy_o = mul_busy;
  assign mul_edwards_o = mul_mode.edwards;

  logic unused_mul;
  assign unused_mul = ^{mul_mode, derived.digits, derived.fold_chunks, derived.fold_wait};

  // ALU set-up
  localparam int unsigned Bits = MaxWords * WordBits;
  logic [Bits-1:0] alu_mod_p;
  logic [Bits-1:0] alu_mod_n;
  logic [Bits-1:0] alu_low_mask;
  chunk_index_t alu_chunks_p;
  chunk_index_t alu_chunks_n;
  chunk_index_t alu_chunks_min;
  degree_t alu_shift[4];
  degree_t alu_term[4];

  ipk_alu_setup u_alu_setup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid),
      .cfg_i        (cfg),
      .busy_o       (alu_busy),
      .configured_o (alu_configured_o),
      .mod_p_o      (alu_mod_p),
      .mod_n_o      (alu_mod_n),
      .chunks_p_o   (alu_chunks_p),
      .chunks_n_o   (alu_chunks_n),
      .chunks_min_o (alu_chunks_min),
      .binary_o     (alu_binary_o),
      .fast_binary_o(alu_fast_o),
      .low_mask_o   (alu_low_mask),
      .shift_o      (alu_shift),
      .term_degree_o(alu_term),
      .term_enable_o(alu_term_enable_o)
  );

  always_comb begin
    alu_low_bits_o = '0;
    for (int i = 0; i < Bits; i++) begin
      alu_low_bits_o = alu_low_bits_o + 10'(alu_low_mask[i]);
    end
  end

  assign alu_shift_o = alu_shift[term_i];
  assign alu_term_o  = alu_term[term_i];

  logic unused_alu;
  assign unused_alu = ^{alu_mod_p, alu_mod_n, alu_chunks_p, alu_chunks_n, alu_chunks_min};

  // Scalar register, for the exponents p - 2 (or 2^m - 2), (p - 3) / 2 and n - 2
  logic scalar_rand_ready;
  logic scalar_blind_busy;
  loop_count_t scalar_slots;
  logic scalar_parity_error;
  logic scalar_range_invalid;

  ipk_proto_scalar u_scalar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (1'b0),
      .cfg_valid_i    (cfg_valid),
      .cfg_i          (cfg),
      .load_valid_i   (1'b0),
      .load_public_i  (1'b1),
      .load_bank_i    (1'b0),
      .load_cofactor_i(1'b0),
      .load_chunk_i   ('0),
      .load_data_i    ('0),
      .load_mask_i    ('0),
      .blind_start_i  (1'b0),
      .rand_valid_i   (1'b0),
      .rand_ready_o   (scalar_rand_ready),
      .rand_i         ('0),
      .blind_busy_o   (scalar_blind_busy),
      .slots_o        (scalar_slots),
      .parity_error_o (scalar_parity_error),
      .range_invalid_o(scalar_range_invalid),
      .scalar_req_i   (scalar_req_i),
      .scalar_rsp_o   (scalar_rsp_o)
  );

  logic unused_scalar;
  assign unused_scalar = ^{scalar_rand_ready, scalar_blind_busy, scalar_slots, scalar_parity_error,
                           scalar_range_invalid};

  logic unused_header;
  assign unused_header = ^{rom_header, rom_valid};

endmodule
