// Entropy service for the four cores.
// 32-bit source words are paired into 64-bit words (first word low) and queued, and one
// holding register per core is refilled round-robin from the queue, so a core takes a word
// with a plain valid/ready handshake. A health failure discards the queue and the holding
// registers and stops service until the flag is low and the queue is full again.
module ipk_rng
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type rng_rsp_t = ipk_pkg::rng_rsp_t,
    parameter int unsigned Depth = 8
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         ent_valid_i,
    output logic                         ent_ready_o,
    input  logic     [             31:0] ent_data_i,
    input  logic                         ent_health_fail_i,
    output logic     [Cfg.num_cores-1:0] rng_valid_o,
    input  logic     [Cfg.num_cores-1:0] rng_ready_i,
    output rng_rsp_t [Cfg.num_cores-1:0] rng_o,
    output logic                         entropy_fail_o
);

  localparam int unsigned Cores = Cfg.num_cores;
  localparam int unsigned CoreBits = (Cores > 1) ? $clog2(Cores) : 1;
  localparam int unsigned CountBits = $clog2(Depth + 1);

  logic active;
  logic failing;
  logic half_valid;
  logic [31:0] half;

  // Intake, discarding while the flag is high
  logic queue_ready;
  logic queue_push;
  logic queue_valid;
  logic queue_pop;
  word_t queue_data;
  logic [CountBits-1:0] queue_count;
  logic take;

  assign ent_ready_o = active && (ent_health_fail_i || !half_valid || queue_ready);
  assign take = ent_valid_i && ent_ready_o && !ent_health_fail_i;
  assign queue_push = take && half_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= 1'b0;
      half_valid <= 1'b0;
      half <= '0;
    end else begin
      active <= 1'b1;
      if (ent_health_fail_i) begin
        half_valid <= 1'b0;
        half <= '0;
      end else if (take) begin
        half_valid <= !half_valid;
        half <= half_valid ? '0 : ent_data_i;
      end
    end
  end

  ipk_fifo #(
      .entry_t(word_t),
      .Depth  (Depth)
  ) u_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (ent_health_fail_i),
      .push_valid_i(queue_push),
      .push_ready_o(queue_ready),
      .push_data_i ({ent_data_i, half}),
      .pop_valid_o (queue_valid),
      .pop_ready_i (queue_pop),
      .pop_data_o  (queue_data),
      .count_o     (queue_count)
  );

  // Failure state, cleared once the queue has refilled after the flag fell
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failing <= 1'b0;
    end else if (ent_health_fail_i) begin
      failing <= 1'b1;
    end else if (queue_count == CountBits'(Depth)) begin
      failing <= 1'b0;
    end
  end

  assign entropy_fail_o = failing || ent_health_fail_i;

  // Round-robin refill of the holding registers
  logic [Cores-1:0] held;
  word_t held_data[Cores];
  logic [CoreBits-1:0] round_robin;
  logic [CoreBits-1:0] fill_core;
  logic fill_any;

  always_comb begin
    fill_core = round_robin;
    fill_any  = 1'b0;
    for (int offset = Cores - 1; offset >= 0; offset--) begin
      logic [CoreBits-1:0] candidate;
      candidate = round_robin + CoreBits'(offset);
      if (!held[candidate]) begin
        fill_core = candidate;
        fill_any  = 1'b1;
      end
    end
  end

  assign queue_pop = queue_valid && fill_any && !entropy_fail_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held <= '0;
      round_robin <= '0;
      for (int core = 0; core < Cores; core++) begin
        held_data[core] <= '0;
      end
    end else if (ent_health_fail_i) begin
      held <= '0;
      for (int core = 0; core < Cores; core++) begin
        held_data[core] <= '0;
      end
    end else begin
      for (int core = 0; core < Cores; core++) begin
        if (rng_valid_o[core] && rng_ready_i[core]) begin
          held[core] <= 1'b0;
        end
      end
      if (queue_pop) begin
        held[fill_core] <= 1'b1;
        held_data[fill_core] <= queue_data;
        round_robin <= (fill_core == CoreBits'(Cores - 1)) ? '0 : fill_core + 1'b1;
      end
    end
  end

  always_comb begin
    for (int core = 0; core < Cores; core++) begin
      rng_valid_o[core] = held[core] && !entropy_fail_o;
      rng_o[core].data  = held_data[core];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) !rst_ni |-> !ent_ready_o)
  else $error("entropy port ready during reset");
  assert property (@(posedge clk_i) disable iff (!rst_ni) active && ent_health_fail_i |->
                   ent_ready_o)
  else $error("entropy port not draining during a health failure");
  assert property (@(posedge clk_i) disable iff (!rst_ni) entropy_fail_o |-> rng_valid_o == '0)
  else $error("random word served in the failure state");
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_ready)
  else $error("entropy queue overflow");
  for (genvar core = 0; core < Cores; core++) begin : g_core_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rng_valid_o[core] && !rng_ready_i[core]
                     |=> entropy_fail_o || (rng_valid_o[core] && $stable(
        rng_o[core]
    )))
    else $error("random word changed while stalled");
  end
`endif

endmodule
