// Key-slot state changes, bound into ipk_keys
module ipk_keys_cover
  import ipk_pkg::*;
#(
    parameter int unsigned Slots = 32
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input key_meta_t    [Slots-1:0] meta_o,
    input logic                     zeroize_valid_i,
    input key_zeroize_t             zeroize_i,
    input logic                     sweep_o,
    input logic                     grant_valid_o,
    input logic                     grant_denied_o
);

  key_meta_t [Slots-1:0] meta_q;
  logic empty_to_pending;
  logic pending_to_valid;
  logic pending_to_empty;
  logic valid_to_pending;
  logic valid_to_empty;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= '0;
    end else begin
      meta_q <= meta_o;
    end
  end

  always_comb begin
    empty_to_pending = 1'b0;
    pending_to_valid = 1'b0;
    pending_to_empty = 1'b0;
    valid_to_pending = 1'b0;
    valid_to_empty   = 1'b0;
    for (int slot = 0; slot < Slots; slot++) begin
      empty_to_pending |= !meta_q[slot].valid && !meta_q[slot].pending && meta_o[slot].pending;
      pending_to_valid |= meta_q[slot].pending && meta_o[slot].valid;
      pending_to_empty |= meta_q[slot].pending && !meta_o[slot].pending && !meta_o[slot].valid;
      valid_to_pending |= meta_q[slot].valid && meta_o[slot].pending;
      valid_to_empty |= meta_q[slot].valid && !meta_o[slot].valid && !meta_o[slot].pending;
    end
  end

  // Slot state changes
  slot_empty_to_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) empty_to_pending);
  slot_pending_to_valid :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pending_to_valid);
  slot_pending_to_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pending_to_empty);
  slot_valid_to_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_to_pending);
  slot_valid_to_empty :
  cover property (@(posedge clk_i) disable iff (!rst_ni) valid_to_empty);

  // Zeroize commands, grants and sweeps
  zeroize_one :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_valid_i && !zeroize_i.all);
  zeroize_all :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_valid_i && zeroize_i.all);
  zeroize_in_sweep :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_valid_i && sweep_o);
  grant_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o && grant_denied_o);

endmodule

bind ipk_keys ipk_keys_cover #(.Slots(Slots)) u_keys_cover (.*);
