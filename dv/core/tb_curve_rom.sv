// Testbench stand-in for the curve ROM, answered by the harness from OpenSSL's parameters
module ipk_curve_rom
  import ipk_pkg::*;
(
    input  curve_id_e   curve_i,
    input  curve_item_e item_i,
    input  word_count_t word_i,
    output word_t       data_o
);

  import "DPI-C" pure function longint unsigned tb_curve_rom_word(
    input int curve,
    input int item,
    input int word
  );

  always_comb begin
    data_o = tb_curve_rom_word(int'(curve_i), int'(item_i), int'(word_i));
  end

endmodule
