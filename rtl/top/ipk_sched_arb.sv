// Ring arbiter: strict priority, then weighted round-robin within a level.
// Each priority level keeps its own current ring and a credit count. The current ring
// keeps winning while it requests and has credit left, then the next requesting ring of
// that level after it takes over with its weight as the new credit.
module ipk_sched_arb
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter int unsigned PriorityBits = 2,
    parameter int unsigned WeightBits = 4
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic     [Cfg.num_rings-1:0]                   request_i,
    input  logic     [Cfg.num_rings-1:0][PriorityBits-1:0] priority_i,
    input  logic     [Cfg.num_rings-1:0][  WeightBits-1:0] weight_i,
    output logic                                           grant_valid_o,
    output ring_id_t                                       grant_ring_o,
    input  logic                                           grant_ready_i
);

  localparam int unsigned NumRings = Cfg.num_rings;
  localparam int unsigned Levels = 1 << PriorityBits;

  typedef logic [PriorityBits-1:0] level_t;
  typedef logic [WeightBits-1:0] credit_t;

  ring_id_t [Levels-1:0] current_q;
  credit_t [Levels-1:0] credit_q;

  // Highest requesting level
  logic [Levels-1:0] level_active;
  level_t top_level;

  always_comb begin
    level_active = '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      if (request_i[ring]) begin
        level_active[priority_i[ring]] = 1'b1;
      end
    end
    top_level = '0;
    for (int level = 0; level < Levels; level++) begin
      if (level_active[level]) begin
        top_level = level_t'(level);
      end
    end
  end

  // Rings competing at that level
  logic [NumRings-1:0] eligible;

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      eligible[ring] = request_i[ring] && priority_i[ring] == top_level;
    end
  end

  // Next eligible ring after the current one, wrapping
  ring_id_t current;
  logic [NumRings-1:0] above_current;
  logic [NumRings-1:0] eligible_above;
  ring_id_t first_above;
  ring_id_t first_any;
  ring_id_t next_ring;
  logic keep_current;

  assign current = current_q[top_level];

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      above_current[ring] = ring_id_t'(ring) > current;
    end
  end

  assign eligible_above = eligible & above_current;

  always_comb begin
    first_above = '0;
    first_any   = '0;
    for (int ring = NumRings - 1; ring >= 0; ring--) begin
      if (eligible_above[ring]) begin
        first_above = ring_id_t'(ring);
      end
      if (eligible[ring]) begin
        first_any = ring_id_t'(ring);
      end
    end
  end

  assign next_ring = (eligible_above != '0) ? first_above : first_any;
  assign keep_current = eligible[current] && credit_q[top_level] != '0;

  assign grant_valid_o = request_i != '0;
  assign grant_ring_o = keep_current ? current : next_ring;

  // Credit bookkeeping
  credit_t reload;

  assign reload = (weight_i[next_ring] == '0) ? '0 : weight_i[next_ring] - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q <= '0;
      credit_q  <= '0;
    end else if (grant_valid_o && grant_ready_i) begin
      if (keep_current) begin
        credit_q[top_level] <= credit_q[top_level] - 1'b1;
      end else begin
        current_q[top_level] <= next_ring;
        credit_q[top_level]  <= reload;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_valid_o |-> request_i[grant_ring_o])
  else $error("grant to a ring that does not request");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_valid_o |-> priority_i[grant_ring_o] == top_level)
  else $error("grant below the highest requesting priority");
`endif

endmodule
