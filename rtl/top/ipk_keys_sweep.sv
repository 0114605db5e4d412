// Key RAM sweep: overwrites every marked slot's 16-word row with zeros.
// Slots are marked by reset, by zeroize and by a failed writer's wipe, and a mark
// set while a sweep runs joins it. The lowest marked slot goes next.
module ipk_keys_sweep
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter int unsigned RowWords = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic      [Cfg.num_key_slots-1:0] mark_i,
    input  logic      [Cfg.num_key_slots-1:0] report_i,
    output logic                              busy_o,
    output logic                              reported_o,
    output logic                              write_o,
    output key_slot_t                         slot_o,
    output logic      [ $clog2(RowWords)-1:0] word_o
);

  localparam int unsigned Slots = Cfg.num_key_slots;
  localparam int unsigned RowBits = $clog2(RowWords);

  logic [Slots-1:0] marked;
  logic [Slots-1:0] reported;
  logic active;
  key_slot_t slot;
  logic [RowBits-1:0] word;
  logic row_done;

  // Lowest marked slot
  key_slot_t next_slot;

  always_comb begin
    next_slot = '0;
    for (int index = Slots - 1; index >= 0; index--) begin
      if (marked[index]) begin
        next_slot = key_slot_t'(index);
      end
    end
  end

  assign row_done = active && word == RowBits'(RowWords - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marked <= '1;
      reported <= '1;
      active <= 1'b0;
      slot <= '0;
      word <= '0;
    end else begin
      for (int index = 0; index < Slots; index++) begin
        if (mark_i[index]) begin
          marked[index] <= 1'b1;
          reported[index] <= report_i[index] || (marked[index] && reported[index] &&
                                                 !(row_done && slot == key_slot_t'(index)));
        end else if (row_done && slot == key_slot_t'(index)) begin
          marked[index]   <= 1'b0;
          reported[index] <= 1'b0;
        end
      end

      if (!active) begin
        active <= |marked;
        slot   <= next_slot;
        word   <= '0;
      end else if (row_done) begin
        active <= 1'b0;
      end else begin
        word <= word + 1'b1;
      end
    end
  end

  assign busy_o = |marked;
  assign reported_o = |(marked & reported);
  assign write_o = active;
  assign slot_o = slot;
  assign word_o = word;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_o |-> marked[slot])
  else $error("key sweep writes a slot that is not marked");
  assert property (@(posedge clk_i) disable iff (!rst_ni) |reported |-> busy_o)
  else $error("key sweep reported without a mark");
`endif

endmodule
