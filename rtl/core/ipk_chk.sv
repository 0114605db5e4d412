// Job status and fault collection of one core.
// ipk_proto arms a check around each routine call that compares (predicate, all or any, and
// the status to report), and we fold the call's ALU flags into one verdict when it closes
// the check. Parity errors, sequencer faults and protocol errors give FAULT, and the first
// failing status sticks until the next job. The job's curve mode is kept here under parity.
module ipk_chk
  import ipk_pkg::*;
#(
    parameter type cfg_t   = ipk_pkg::cfg_wr_t,
    parameter type flags_t = ipk_pkg::alu_flags_t,
    parameter type check_t = ipk_pkg::check_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Curve set-up bus
    input  logic        cfg_valid_i,
    input  cfg_t        cfg_i,
    output curve_mode_t curve_mode_o,

    // Checks from ipk_proto
    input logic clear_i,
    input logic check_valid_i,
    input check_t check_i,
    input logic close_i,
    input logic fail_valid_i,
    input status_e fail_status_i,

    // Compare flags from ipk_alu
    input logic   flags_valid_i,
    input flags_t flags_i,

    // Faults
    input logic seq_fault_i,
    input logic proto_parity_error_i,

    // Verdict
    output logic    error_o,
    output status_e status_o
);

  // Check state, covered by one parity bit
  typedef struct packed {
    logic       armed;
    check_t     check;
    logic       seen;
    logic       result;
    logic [1:0] phase;
    logic       infinity;
    logic       in_range;
    logic       error;
    status_e    status;
  } check_state_t;

  check_state_t state_q, state_d;
  logic state_parity_q;
  curve_mode_t mode_q;
  logic mode_parity_q;

  logic predicate;
  logic pair;
  logic pair_result;
  logic pair_complete;
  logic unexpected_flags;
  logic close_failed;
  logic parity_error;
  logic raise;
  status_e raise_status;

  // Signature compare, the one check with a fixed flag order: Z with Z (infinity), X with
  // r Z, then pairs of (r below p - j n, X with (r + j n) Z)
  logic compare_result;

  always_comb begin
    unique case (state_q.phase)
      2'd0: compare_result = 1'b0;
      2'd1: compare_result = flags_i.equal;
      2'd2: compare_result = state_q.result;
      default: compare_result = state_q.result || (state_q.in_range && flags_i.equal);
    endcase
  end

  // Compare predicate
  always_comb begin
    unique case (state_q.check.pred)
      CheckEqual:   predicate = flags_i.equal;
      CheckLess:    predicate = flags_i.less;
      CheckRange:   predicate = flags_i.less && !flags_i.a_zero;
      CheckZero:    predicate = flags_i.a_zero;
      CheckNonzero: predicate = !flags_i.a_zero;
      default:      predicate = 1'b0;
    endcase
  end

  // Pair checks of the Edwards routines take exactly two compares. The first gives equal
  // (both equal) or X zero (identity), and the second Y = Z.
  assign pair = state_q.check.pred inside {CheckEqualPair, CheckIdentity, CheckNotIdentity};
  assign pair_complete = (state_q.phase == 2'd2);

  always_comb begin
    pair_result = state_q.result;
    if (state_q.phase == 2'd0) begin
      pair_result = (state_q.check.pred == CheckEqualPair) ? flags_i.equal : flags_i.a_zero;
    end else if (state_q.phase == 2'd1) begin
      pair_result = state_q.result && flags_i.equal;
      if (state_q.check.pred == CheckNotIdentity) begin
        pair_result = !pair_result;
      end
    end
  end

  logic mode_error;

  assign mode_error = ^mode_q != mode_parity_q;
  assign parity_error = (^state_q != state_parity_q) || mode_error;

  // A compare that nobody armed means the step sequence and the microcode disagree, and a
  // closed check that saw no compare cannot have tested anything. Both count as faults.
  assign unexpected_flags = flags_valid_i && !state_q.armed;
  assign close_failed = close_i && state_q.armed && !(state_q.seen && state_q.result &&
      (state_q.check.pred != CheckCompare || (state_q.phase == 2'd2 && !state_q.infinity)) &&
      (!pair || pair_complete));

  always_comb begin
    raise = 1'b0;
    raise_status = StatusFault;
    if (parity_error || seq_fault_i || proto_parity_error_i || unexpected_flags) begin
      raise = 1'b1;
    end else if (close_i && !state_q.armed) begin
      raise = 1'b1;
    end else if (close_failed) begin
      raise = 1'b1;
      raise_status = (state_q.seen && (!pair || pair_complete)) ? state_q.check.fail_status :
          StatusFault;
    end else if (fail_valid_i) begin
      raise = 1'b1;
      raise_status = fail_status_i;
    end
  end

  // Next check state
  always_comb begin
    state_d = state_q;

    if (clear_i) begin
      state_d = '0;
      state_d.status = StatusOk;
      // The mode is cleared with the check state, so an upset of it fails the job it meets
      // and no later one, because that job can end before set-up writes the mode again
      if (mode_error) begin
        state_d.error  = 1'b1;
        state_d.status = StatusFault;
      end
    end else begin
      if (check_valid_i) begin
        state_d.armed = 1'b1;
        state_d.check = check_i;
        state_d.seen = 1'b0;
        state_d.result = !check_i.any;
        state_d.phase = '0;
        state_d.infinity = 1'b0;
        state_d.in_range = 1'b0;
      end else if (close_i) begin
        state_d.armed = 1'b0;
      end else if (flags_valid_i && state_q.armed && state_q.check.pred == CheckCompare) begin
        state_d.seen   = 1'b1;
        state_d.result = compare_result;
        state_d.phase  = (state_q.phase == 2'd3) ? 2'd2 : state_q.phase + 2'd1;
        if (state_q.phase == 2'd0) begin
          state_d.infinity = flags_i.a_zero;
        end
        if (state_q.phase == 2'd2) begin
          state_d.in_range = flags_i.less;
        end
      end else if (flags_valid_i && state_q.armed && pair) begin
        state_d.seen   = 1'b1;
        state_d.result = pair_result;
        state_d.phase  = (state_q.phase == 2'd3) ? 2'd3 : state_q.phase + 2'd1;
      end else if (flags_valid_i && state_q.armed) begin
        state_d.seen = 1'b1;
        state_d.result = state_q.check.any ? (state_q.result || predicate)
                                           : (state_q.result && predicate);
      end

      if (raise && !state_q.error) begin
        state_d.error  = 1'b1;
        state_d.status = raise_status;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      state_parity_q <= 1'b0;
    end else begin
      state_q <= state_d;
      state_parity_q <= ^state_d;
    end
  end

  // Curve mode of the job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= '0;
      mode_parity_q <= 1'b0;
    end else if (clear_i) begin
      mode_q <= '0;
      mode_parity_q <= 1'b0;
    end else if (cfg_valid_i && cfg_i.sel == CfgMode) begin
      mode_q <= curve_mode_t'(cfg_i.data[$bits(curve_mode_t)-1:0]);
      mode_parity_q <= ^cfg_i.data[$bits(curve_mode_t)-1:0];
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_i.index, cfg_i.data[WordBits-1:$bits(curve_mode_t)]};

  assign curve_mode_o = mode_q;
  assign error_o = state_q.error;
  assign status_o = state_q.status;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(check_valid_i && close_i))
  else $error("check armed and closed in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_o && !clear_i |=> error_o && $stable(
      status_o
  ))
  else $error("job status changed after it failed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fail_valid_i |-> fail_status_i != StatusOk)
  else $error("failure reported with status OK");
`endif

endmodule
