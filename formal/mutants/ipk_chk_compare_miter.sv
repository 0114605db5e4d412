// Original and row-43 mutant of ipk_chk side by side, every output compared
module ipk_chk_compare_miter
  import ipk_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input logic       cfg_valid_i,
    input cfg_wr_t    cfg_i,
    input logic       clear_i,
    input logic       check_valid_i,
    input check_req_t check_i,
    input logic       close_i,
    input logic       fail_valid_i,
    input status_e    fail_status_i,
    input logic       flags_valid_i,
    input alu_flags_t flags_i,
    input logic       seq_fault_i,
    input logic       proto_parity_error_i
);

  typedef struct packed {
    curve_mode_t curve_mode;
    logic        error;
    status_e     status;
  } observed_t;

  observed_t gold;
  observed_t gate;

  ipk_chk_gold u_gold (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_valid_i         (cfg_valid_i),
      .cfg_i               (cfg_i),
      .curve_mode_o        (gold.curve_mode),
      .clear_i             (clear_i),
      .check_valid_i       (check_valid_i),
      .check_i             (check_i),
      .close_i             (close_i),
      .fail_valid_i        (fail_valid_i),
      .fail_status_i       (fail_status_i),
      .flags_valid_i       (flags_valid_i),
      .flags_i             (flags_i),
      .seq_fault_i         (seq_fault_i),
      .proto_parity_error_i(proto_parity_error_i),
      .error_o             (gold.error),
      .status_o            (gold.status)
  );

  ipk_chk_gate u_gate (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_valid_i         (cfg_valid_i),
      .cfg_i               (cfg_i),
      .curve_mode_o        (gate.curve_mode),
      .clear_i             (clear_i),
      .check_valid_i       (check_valid_i),
      .check_i             (check_i),
      .close_i             (close_i),
      .fail_valid_i        (fail_valid_i),
      .fail_status_i       (fail_status_i),
      .flags_valid_i       (flags_valid_i),
      .flags_i             (flags_i),
      .seq_fault_i         (seq_fault_i),
      .proto_parity_error_i(proto_parity_error_i),
      .error_o             (gate.error),
      .status_o            (gate.status)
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

  // Invariants that make the equality inductive. The two check states differ at most in the
  // result of a signature compare that has taken its first flags (phase 1), which the next
  // flags overwrite and a close in phase 1 fails whatever it holds. Each parity bit matches
  // its own state.
  logic state_rest_equal;
  logic phase_one_compare;

  assign state_rest_equal = {u_gold.state_q.armed, u_gold.state_q.check, u_gold.state_q.seen,
                             u_gold.state_q.phase, u_gold.state_q.infinity,
                             u_gold.state_q.in_range, u_gold.state_q.error, u_gold.state_q.status}
      == {u_gate.state_q.armed, u_gate.state_q.check, u_gate.state_q.seen, u_gate.state_q.phase,
          u_gate.state_q.infinity, u_gate.state_q.in_range, u_gate.state_q.error,
          u_gate.state_q.status};

  assign phase_one_compare = u_gold.state_q.check.pred == CheckCompare
      && u_gold.state_q.phase == 2'd1;

  always_comb begin
    assert (state_rest_equal);
    assert (u_gold.state_q.result == u_gate.state_q.result || phase_one_compare);
    assert (u_gold.state_parity_q == ^u_gold.state_q);
    assert (u_gate.state_parity_q == ^u_gate.state_q);
    assert (u_gold.mode_q == u_gate.mode_q);
    assert (u_gold.mode_parity_q == u_gate.mode_parity_q);
  end

  // Cover the two results differing, which a close in phase 1 or the next flags then meet
  always_comb begin
    cover (u_gold.state_q.result != u_gate.state_q.result && (close_i || flags_valid_i));
  end

endmodule
