// ROM curve tables in the memory format of a loaded curve, one word per index
module ipk_sched_rom
  import ipk_pkg::*;
(
    input  curve_id_e   curve_i,
    input  stage_addr_t index_i,
    output word_t       data_o,
    output word_count_t words_p_o,
    output word_count_t words_n_o
);

  curve_item_e item;
  word_count_t word;
  word_t rom_word;
  curve_mode_t mode;
  word_t header;
  logic rom_valid;

  ipk_curve_rom u_rom (
      .curve_i (curve_i),
      .item_i  (item),
      .word_i  (word),
      .word_o  (rom_word),
      .mode_o  (mode),
      .header_o(header),
      .valid_o (rom_valid)
  );

  assign words_p_o = mode.words_p;
  assign words_n_o = mode.words_n;

  // Segment of the table that holds the index
  typedef logic [StageAddrBits:0] position_t;

  position_t wp;
  position_t wn;
  position_t offset;
  position_t start_a;
  position_t start_b;
  position_t start_gx;
  position_t start_gy;
  position_t start_n;
  position_t start_h;

  assign wp = position_t'(mode.words_p);
  assign wn = position_t'(mode.words_n);
  assign offset = position_t'(index_i);
  assign start_a = (mode.field_mode == FieldPrime) ? position_t'(1) + wp : position_t'(1);
  assign start_b = start_a + wp;
  assign start_gx = start_b + wp;
  assign start_gy = start_gx + wp;
  assign start_n = start_gy + wp;
  assign start_h = start_n + wn;

  always_comb begin
    item = CurveItemP;
    word = word_count_t'(offset - position_t'(1));
    if (offset >= start_h) begin
      item = CurveItemCofactor;
      word = word_count_t'(offset - start_h);
    end else if (offset >= start_n) begin
      item = CurveItemN;
      word = word_count_t'(offset - start_n);
    end else if (offset >= start_gy) begin
      item = CurveItemGy;
      word = word_count_t'(offset - start_gy);
    end else if (offset >= start_gx) begin
      item = CurveItemGx;
      word = word_count_t'(offset - start_gx);
    end else if (offset >= start_b) begin
      item = CurveItemB;
      word = word_count_t'(offset - start_b);
    end else if (offset >= start_a) begin
      item = CurveItemA;
      word = word_count_t'(offset - start_a);
    end
  end

  logic unused_mode;

  assign unused_mode = ^{mode.m, mode.k1, mode.k2, mode.k3, mode.pentanomial, mode.edwards};

  assign data_o = (index_i == '0) ? header : (offset > start_h || !rom_valid) ? '0 : rom_word;

endmodule
