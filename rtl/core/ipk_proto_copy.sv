// Operand copy from the staging bank into the register file.
// We read the operand one word at a time, interleaved with the matching word of the
// modulus, and write each word into the register file as it passes. A funnel shift on the
// word stream takes the leftmost bits of a digest, and a serial compare from the least
// significant word up gives the range flags. On a binary field the bound is 2^m, whose words
// we form here, since the staged table has no p. A masked copy XORs each word with the matching
// word of a mask register as it arrives, so the operand never sits in a flop in the clear, and
// gives no range flags. The cycle count depends only on the word count.
module ipk_proto_copy
  import ipk_pkg::*;
#(
    parameter type cmd_t   = ipk_pkg::copy_cmd_t,
    parameter type rf_wr_t = ipk_pkg::rf_wr_t
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,

    input  logic start_i,
    input  cmd_t cmd_i,
    input  logic masked_i,
    output logic busy_o,
    output logic parity_error_o,
    output logic done_o,
    output logic less_o,
    output logic nonzero_o,

    // Staging reads, data one cycle after the request
    output logic        ram_valid_o,
    output stage_addr_t ram_addr_o,
    input  word_t       ram_rdata_i,

    // Mask register reads, data one cycle after the request
    output logic         mask_read_o,
    output chunk_index_t mask_chunk_o,
    input  chunk_t       mask_data_i,

    // Register file writes
    output logic   rf_wr_valid_o,
    output rf_wr_t rf_wr_o
);

  localparam int unsigned SlotBits = 5;

  typedef logic [SlotBits-1:0] slot_t;

  cmd_t cmd_q;
  logic masked_q;
  logic busy_q;
  logic done_q;
  slot_t slot_q;
  word_t previous_q;
  word_t modulus_q;
  logic less_q;
  logic nonzero_q;

  slot_t last_slot;
  logic [SlotBits-2:0] pair;
  logic [SlotBits-1:0] value_index;
  logic [SlotBits-1:0] arrived_index;
  logic read_slot;
  logic value_arrives;
  logic modulus_arrives;
  logic write_slot;
  word_t arrived;
  word_t top_mask;
  word_t shifted;
  word_t out_word;
  word_count_t out_index;
  word_count_t bound_index;
  word_t power_word;
  logic power_above;

  assign last_slot = slot_t'({cmd_q.words, 1'b1});
  assign pair = slot_q[SlotBits-1:1];

  // Slot 0 reads value word 0, odd slots read modulus word (slot - 1) / 2 and even slots
  // read value word slot / 2. Each word arrives in the slot after its read.
  assign read_slot = busy_q && (slot_q < last_slot);
  assign value_index = SlotBits'(cmd_q.word_shift) + SlotBits'(pair);
  assign ram_valid_o = read_slot;
  assign ram_addr_o = slot_q[0] ? cmd_q.modulus + stage_addr_t'(pair)
                                : cmd_q.src + stage_addr_t'(value_index);

  assign value_arrives = busy_q && slot_q[0];

  // The mask word is read with its value word and arrives with it
  word_t mask_word;

  assign mask_read_o = read_slot && masked_q && !slot_q[0];
  assign mask_chunk_o = chunk_index_t'(value_index >> 2);
  assign mask_word = masked_q ? mask_data_i[arrived_index[1:0]*WordBits+:WordBits] : '0;
  assign modulus_arrives = busy_q && !slot_q[0] && (slot_q != '0);
  assign write_slot = value_arrives && (slot_q != slot_t'(1));
  assign arrived_index = SlotBits'(cmd_q.word_shift) + SlotBits'(pair);

  // Digest words past the given length read as zero, and the top word is masked
  always_comb begin
    if (cmd_q.top_bits >= 7'd64) begin
      top_mask = '1;
    end else begin
      top_mask = (word_t'(1) << cmd_q.top_bits[5:0]) - word_t'(1);
    end
    if (arrived_index >= SlotBits'(cmd_q.in_words)) begin
      arrived = '0;
    end else if (arrived_index == SlotBits'(cmd_q.in_words) - 1'b1) begin
      arrived = ram_rdata_i & top_mask;
    end else begin
      arrived = ram_rdata_i;
    end
  end

  always_comb begin
    shifted = previous_q >> cmd_q.bit_shift;
    if (cmd_q.bit_shift != '0) begin
      shifted = shifted | (arrived << (7'd64 - {1'b0, cmd_q.bit_shift}));
    end
  end

  // Word of 2^m that arrives with the modulus slot. When m fills the words exactly, 2^m lies
  // one word above the operand and its words here are all zero, so every operand is below it.
  assign bound_index = word_count_t'(pair - 1'b1);
  assign power_word = (bound_index == word_count_t'(cmd_q.degree >> 6)) ?
      (word_t'(1) << cmd_q.degree[5:0]) : '0;
  assign power_above = cmd_q.compare && cmd_q.power &&
      (word_count_t'(cmd_q.degree >> 6) == cmd_q.words);

  assign out_word = shifted;
  assign out_index = word_count_t'(pair - 1'b1);

  // The command, the slot counter and busy carry one parity bit, recomputed on every change.
  // The clear at the end of every job returns them to zero, so an upset of the command fails
  // one job and not every later one.
  logic control_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      control_parity_q <= 1'b0;
    end else if (clear_i) begin
      control_parity_q <= 1'b0;
    end else if (start_i) begin
      control_parity_q <= ^{cmd_i, masked_i, 1'b1, slot_t'(0)};
    end else if (busy_q) begin
      control_parity_q <= ^{cmd_q, masked_q, slot_q != last_slot, slot_q + 1'b1};
    end
  end

  assign parity_error_o = ^{cmd_q, masked_q, busy_q, slot_q, control_parity_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= '0;
      masked_q <= 1'b0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      slot_q <= '0;
      previous_q <= '0;
      modulus_q <= '0;
      less_q <= 1'b0;
      nonzero_q <= 1'b0;
    end else if (clear_i) begin
      cmd_q <= '0;
      masked_q <= 1'b0;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      slot_q <= '0;
      previous_q <= '0;
      modulus_q <= '0;
      less_q <= 1'b0;
      nonzero_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (start_i) begin
        cmd_q <= cmd_i;
        masked_q <= masked_i;
        busy_q <= 1'b1;
        slot_q <= '0;
        less_q <= 1'b0;
        nonzero_q <= 1'b0;
      end else if (busy_q) begin
        slot_q <= slot_q + 1'b1;
        if (slot_q == last_slot) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
        if (value_arrives) begin
          previous_q <= arrived ^ mask_word;
        end
        if (modulus_arrives) begin
          if (!cmd_q.compare) begin
            modulus_q <= '0;
          end else if (cmd_q.power) begin
            modulus_q <= power_word;
          end else begin
            modulus_q <= ram_rdata_i;
          end
        end
        if (write_slot && !masked_q) begin
          less_q <= (out_word < modulus_q) || ((out_word == modulus_q) && less_q) || power_above;
          nonzero_q <= nonzero_q || (out_word != '0);
        end
      end
    end
  end

  // The last word also clears the words above it in its chunk, and the even slots 0 and 2,
  // which write nothing else, clear whole chunks above it. The units can work mod n in more
  // words than n has (wp > wn), and a shorter operand must not leave the top words of an
  // earlier value in its register.
  logic last_write;
  logic clear_slot;

  assign last_write = (out_index == cmd_q.words - 1'b1);
  assign clear_slot = busy_q && !slot_q[0] && (pair < (SlotBits - 1)'(cmd_q.clear_count));

  assign rf_wr_valid_o = write_slot || clear_slot;
  assign rf_wr_o.addr = cmd_q.dst;

  always_comb begin
    rf_wr_o.chunk = chunk_index_t'(out_index >> 2);
    rf_wr_o.word_enable = ChunkWords'(1) << out_index[1:0];
    if (last_write) begin
      rf_wr_o.word_enable = ~((ChunkWords'(1) << out_index[1:0]) - 1'b1);
    end
    for (int unsigned lane = 0; lane < ChunkWords; lane++) begin
      rf_wr_o.data[lane*WordBits+:WordBits] = (out_index[1:0] == 2'(lane)) ? out_word : '0;
    end
    if (clear_slot) begin
      rf_wr_o.chunk = cmd_q.clear_chunk + chunk_index_t'(pair);
      rf_wr_o.word_enable = '1;
      rf_wr_o.data = '0;
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign less_o = less_q;
  assign nonzero_o = nonzero_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_q && !clear_i)
  else $error("copy started while busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && masked_i |->
                   cmd_i.bit_shift == '0 && !cmd_i.compare)
  else $error("masked copy with a funnel shift or a compare");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> cmd_i.words != '0 &&
                   32'(cmd_i.words) <= MaxWords)
  else $error("copy word count out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> cmd_i.clear_count <= 2'd2 &&
                   32'(cmd_i.clear_chunk) + 32'(cmd_i.clear_count) <= MaxChunks)
  else $error("copy clears chunks outside a register");
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_slot |-> !write_slot)
  else $error("chunk clear and operand word in one cycle");
`endif

endmodule
