// Original and row-5 mutant of ipk_keys side by side, every output compared
module ipk_keys_stale_miter
  import ipk_pkg::*;
(
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic         [IpkCfg.num_cores-1:0] req_valid_i,
    input key_req_t     [IpkCfg.num_cores-1:0] req_i,
    input logic                                reserve_valid_i,
    input key_reserve_t                        reserve_i,
    input logic                                zeroize_valid_i,
    input key_zeroize_t                        zeroize_i,
    input word_t                               ram_rdata_i
);

  typedef struct packed {
    logic [IpkCfg.num_cores-1:0]          req_ready;
    logic [IpkCfg.num_cores-1:0]          rsp_valid;
    key_rsp_t [IpkCfg.num_cores-1:0]      rsp;
    logic                                 reserve_ready;
    logic                                 grant_valid;
    logic                                 grant_denied;
    key_generation_t                      grant_generation;
    key_meta_t [IpkCfg.num_key_slots-1:0] meta;
    logic                                 sweep;
  } observed_t;

  observed_t gold;
  observed_t gate;

  ipk_keys_gold u_gold (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (gold.req_ready),
      .req_i             (req_i),
      .rsp_valid_o       (gold.rsp_valid),
      .rsp_o             (gold.rsp),
      .reserve_valid_i   (reserve_valid_i),
      .reserve_ready_o   (gold.reserve_ready),
      .reserve_i         (reserve_i),
      .grant_valid_o     (gold.grant_valid),
      .grant_denied_o    (gold.grant_denied),
      .grant_generation_o(gold.grant_generation),
      .zeroize_valid_i   (zeroize_valid_i),
      .zeroize_i         (zeroize_i),
      .meta_o            (gold.meta),
      .sweep_o           (gold.sweep)
  );

  ipk_keys_gate u_gate (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (gate.req_ready),
      .req_i             (req_i),
      .rsp_valid_o       (gate.rsp_valid),
      .rsp_o             (gate.rsp),
      .reserve_valid_i   (reserve_valid_i),
      .reserve_ready_o   (gate.reserve_ready),
      .reserve_i         (reserve_i),
      .grant_valid_o     (gate.grant_valid),
      .grant_denied_o    (gate.grant_denied),
      .grant_generation_o(gate.grant_generation),
      .zeroize_valid_i   (zeroize_valid_i),
      .zeroize_i         (zeroize_i),
      .meta_o            (gate.meta),
      .sweep_o           (gate.sweep)
  );

  // Start in reset
  logic start = 1'b1;

  always_ff @(posedge clk_i) begin
    start <= 1'b0;
  end

  always_comb begin
    if (start) begin
      assume (!rst_ni);
    end
  end

  // Key RAM as a shared black box. Both copies read the same word, which holds while they
  // send it the same requests.
  always_comb begin
    assume (u_gold.ram_rdata == ram_rdata_i);
    assume (u_gate.ram_rdata == ram_rdata_i);
    assert (u_gold.ram_enable == u_gate.ram_enable);
    assert (!u_gold.ram_enable ||
            {u_gold.ram_write, u_gold.ram_addr, u_gold.ram_wdata} ==
            {u_gate.ram_write, u_gate.ram_addr, u_gate.ram_wdata});
  end

  always_comb begin
    assert (gold == gate);
  end

  // Invariants that make the equality inductive. Every register but pipe_stale is equal, and
  // pipe_stale is equal whenever pipe_valid lets the answer stage read it.
  always_comb begin
    assert (u_gold.state == u_gate.state);
    assert (u_gold.round_robin == u_gate.round_robin);
    assert (u_gold.u_sweep.marked == u_gate.u_sweep.marked);
    assert (u_gold.u_sweep.reported == u_gate.u_sweep.reported);
    assert (u_gold.u_sweep.active == u_gate.u_sweep.active);
    assert (u_gold.u_sweep.slot == u_gate.u_sweep.slot);
    assert (u_gold.u_sweep.word == u_gate.u_sweep.word);
    assert (u_gold.pipe_valid == u_gate.pipe_valid);
    assert (u_gold.pipe_core == u_gate.pipe_core);
    assert (u_gold.pipe_read == u_gate.pipe_read);
    assert (u_gold.pipe_denied == u_gate.pipe_denied);
    assert (!u_gold.pipe_valid || u_gold.pipe_stale == u_gate.pipe_stale);
    assert (u_gold.answer_valid == u_gate.answer_valid);
    assert (u_gold.answer_core == u_gate.answer_core);
    assert (u_gold.answer == u_gate.answer);
  end

  // Cover the mutated flop differing once reset ends, so the two copies are not the same design
  always_comb begin
    cover (!start && rst_ni && u_gold.pipe_stale != u_gate.pipe_stale);
  end

endmodule
