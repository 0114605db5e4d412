// Original and row-32 mutant of ipk_proto_random side by side, every output compared
module ipk_proto_random_miter
  import ipk_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        abort_i,
    input logic        start_i,
    input word_count_t words_i,
    input logic        sample_i,
    input logic        below_i,
    input degree_t     bits_i,
    input stage_addr_t modulus_i,
    input rf_addr_t    dst_i,
    input logic        rng_valid_i,
    input rng_rsp_t    rng_i,
    input word_t       ram_rdata_i
);

  typedef struct packed {
    logic        busy;
    logic        done;
    logic        parity_error;
    logic        rng_ready;
    logic        ram_valid;
    stage_addr_t ram_addr;
    logic        rf_wr_valid;
    rf_wr_t      rf_wr;
  } observed_t;

  observed_t gold;
  observed_t gate;

  ipk_proto_random_gold u_gold (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .start_i       (start_i),
      .words_i       (words_i),
      .sample_i      (sample_i),
      .below_i       (below_i),
      .bits_i        (bits_i),
      .modulus_i     (modulus_i),
      .dst_i         (dst_i),
      .busy_o        (gold.busy),
      .done_o        (gold.done),
      .parity_error_o(gold.parity_error),
      .rng_valid_i   (rng_valid_i),
      .rng_ready_o   (gold.rng_ready),
      .rng_i         (rng_i),
      .ram_valid_o   (gold.ram_valid),
      .ram_addr_o    (gold.ram_addr),
      .ram_rdata_i   (ram_rdata_i),
      .rf_wr_valid_o (gold.rf_wr_valid),
      .rf_wr_o       (gold.rf_wr)
  );

  ipk_proto_random_gate u_gate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .start_i       (start_i),
      .words_i       (words_i),
      .sample_i      (sample_i),
      .below_i       (below_i),
      .bits_i        (bits_i),
      .modulus_i     (modulus_i),
      .dst_i         (dst_i),
      .busy_o        (gate.busy),
      .done_o        (gate.done),
      .parity_error_o(gate.parity_error),
      .rng_valid_i   (rng_valid_i),
      .rng_ready_o   (gate.rng_ready),
      .rng_i         (rng_i),
      .ram_valid_o   (gate.ram_valid),
      .ram_addr_o    (gate.ram_addr),
      .ram_rdata_i   (ram_rdata_i),
      .rf_wr_valid_o (gate.rf_wr_valid),
      .rf_wr_o       (gate.rf_wr)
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

  always_comb begin
    assert (gold == gate);
  end

  // Invariants that make the equality inductive. The two control states differ at most in the
  // compare flag of a fill without sampling, and the modulus words agree once a read is held.
  logic state_equal;
  logic modulus_equal;

  assign state_equal = u_gold.state_q.busy == u_gate.state_q.busy &&
      u_gold.state_q.sampling == u_gate.state_q.sampling &&
      u_gold.state_q.below == u_gate.state_q.below &&
      u_gold.state_q.words == u_gate.state_q.words && u_gold.state_q.bits == u_gate.state_q.bits &&
      u_gold.state_q.modulus == u_gate.state_q.modulus && u_gold.state_q.dst == u_gate.state_q.dst &&
      u_gold.state_q.index == u_gate.state_q.index &&
      u_gold.state_q.reading == u_gate.state_q.reading &&
      u_gold.state_q.held == u_gate.state_q.held &&
      u_gold.state_q.nonzero == u_gate.state_q.nonzero;
  assign modulus_equal = u_gold.modulus_q == u_gate.modulus_q;

  always_comb begin
    assert (state_equal);
    assert (u_gold.done_q == u_gate.done_q);
    assert (u_gold.parity_q == ^u_gold.state_q);
    assert (u_gate.parity_q == ^u_gate.state_q);
    assert (!u_gold.state_q.held || modulus_equal);
    assert (u_gold.state_q.less == u_gate.state_q.less ||
            (u_gold.state_q.busy && !u_gold.state_q.sampling));
  end

  // Cover a compare that reads the modulus word after an abort
  logic aborted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted <= 1'b0;
    end else if (abort_i) begin
      aborted <= 1'b1;
    end
  end

  always_comb begin
    cover (aborted && gold.rng_ready && rng_valid_i && u_gold.state_q.sampling &&
           u_gold.state_q.below);
  end

endmodule
