// Check unit testbench: predicates, the signature compare sequence, faults and clearing
module tb_chk;
  import ipk_pkg::*;

  logic clk;
  logic rst_n;
  logic cfg_valid;
  cfg_wr_t cfg;
  curve_mode_t curve_mode;
  logic clear;
  logic check_valid;
  check_req_t check;
  logic close;
  logic fail_valid;
  status_e fail_status;
  logic flags_valid;
  alu_flags_t flags;
  logic seq_fault;
  logic proto_parity_error;
  logic error;
  status_e status;

  curve_mode_t mode;
  int unsigned passed;
  int unsigned failed;

  ipk_chk dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .cfg_valid_i         (cfg_valid),
      .cfg_i               (cfg),
      .curve_mode_o        (curve_mode),
      .clear_i             (clear),
      .check_valid_i       (check_valid),
      .check_i             (check),
      .close_i             (close),
      .fail_valid_i        (fail_valid),
      .fail_status_i       (fail_status),
      .flags_valid_i       (flags_valid),
      .flags_i             (flags),
      .seq_fault_i         (seq_fault),
      .proto_parity_error_i(proto_parity_error),
      .error_o             (error),
      .status_o            (status)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic expect_that(input logic condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s (error %0d, status 0x%02h)", what, error, status);
    end
  endtask

  task automatic idle();
    cfg_valid = 1'b0;
    cfg = '0;
    clear = 1'b0;
    check_valid = 1'b0;
    check = '0;
    close = 1'b0;
    fail_valid = 1'b0;
    fail_status = StatusOk;
    flags_valid = 1'b0;
    flags = '0;
    seq_fault = 1'b0;
    proto_parity_error = 1'b0;
  endtask

  task automatic new_job();
    @(negedge clk);
    clear = 1'b1;
    @(negedge clk);
    clear = 1'b0;
  endtask

  task automatic arm(input check_pred_e pred, input logic any, input status_e fail);
    @(negedge clk);
    check_valid = 1'b1;
    check = '{pred: pred, any: any, fail_status: fail};
    @(negedge clk);
    check_valid = 1'b0;
  endtask

  task automatic flag(input logic equal, input logic less, input logic a_zero);
    @(negedge clk);
    flags_valid = 1'b1;
    flags = '{equal: equal, less: less, a_zero: a_zero};
    @(negedge clk);
    flags_valid = 1'b0;
  endtask

  task automatic close_check();
    @(negedge clk);
    close = 1'b1;
    @(negedge clk);
    close = 1'b0;
    @(negedge clk);
  endtask

  // Signature compare: Z flag, X with r Z, then (less, equal) pairs
  task automatic compare_case(input logic z_zero, input logic first_equal, input int pairs,
                              input logic [7:0] less_bits, input logic [7:0] equal_bits,
                              input logic drop_last, input logic expect_pass, input string what);
    new_job();
    arm(CheckCompare, 1'b0, StatusSigInvalid);
    flag(1'b1, 1'b0, z_zero);
    flag(first_equal, 1'b0, 1'b0);
    for (int j = 0; j < pairs; j++) begin
      flag(1'b0, less_bits[j], 1'b0);
      if (!(drop_last && j == pairs - 1)) begin
        flag(equal_bits[j], 1'b0, 1'b0);
      end
    end
    close_check();
    if (expect_pass) begin
      expect_that(!error, {what, " passes"});
    end else begin
      expect_that(error && status == StatusSigInvalid, {what, " gives SIG_INVALID"});
    end
  endtask

  // Pair checks of the Edwards routines: two compares, each given as (equal, a_zero)
  task automatic pair_case(input check_pred_e pred, input int compares, input logic [2:0] equal,
                           input logic [2:0] a_zero, input status_e expect_status,
                           input string what);
    new_job();
    arm(pred, 1'b0, StatusSigInvalid);
    for (int j = 0; j < compares; j++) begin
      flag(equal[j], 1'b0, a_zero[j]);
    end
    close_check();
    if (expect_status == StatusOk) begin
      expect_that(!error, {what, " passes"});
    end else begin
      expect_that(error && status == expect_status, {what, " fails with its status"});
    end
  endtask

  initial begin
    passed = 0;
    failed = 0;
    idle();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    expect_that(!error && status == StatusOk, "no error after reset");

    // Set-up bus keeps the curve mode
    @(negedge clk);
    cfg_valid = 1'b1;
    cfg.sel = CfgMode;
    mode = '0;
    mode.field_mode = FieldPrime;
    mode.words_p = 4'd4;
    mode.words_n = 4'd4;
    cfg.data = 64'(mode);
    @(negedge clk);
    cfg_valid = 1'b0;
    expect_that(curve_mode == mode, "curve mode taken from the set-up bus");
    expect_that(!error, "set-up raises no error");

    // Equal on every compare
    new_job();
    arm(CheckEqual, 1'b0, StatusPointInvalid);
    flag(1'b1, 1'b0, 1'b0);
    flag(1'b1, 1'b1, 1'b0);
    close_check();
    expect_that(!error, "all compares equal passes");

    new_job();
    arm(CheckEqual, 1'b0, StatusPointInvalid);
    flag(1'b1, 1'b0, 1'b0);
    flag(1'b0, 1'b1, 1'b0);
    close_check();
    expect_that(error && status == StatusPointInvalid, "one unequal compare gives its status");

    // Any-of and the other predicates
    new_job();
    arm(CheckEqual, 1'b1, StatusSigInvalid);
    flag(1'b0, 1'b0, 1'b0);
    flag(1'b1, 1'b0, 1'b0);
    close_check();
    expect_that(!error, "any-of passes with one equal compare");

    new_job();
    arm(CheckRange, 1'b0, StatusScalarInvalid);
    flag(1'b0, 1'b1, 1'b1);
    close_check();
    expect_that(error && status == StatusScalarInvalid, "range check rejects zero");

    new_job();
    arm(CheckRange, 1'b0, StatusScalarInvalid);
    flag(1'b0, 1'b1, 1'b0);
    close_check();
    expect_that(!error, "range check accepts a nonzero value below the bound");

    new_job();
    arm(CheckNonzero, 1'b0, StatusPointInvalid);
    flag(1'b0, 1'b0, 1'b1);
    close_check();
    expect_that(error && status == StatusPointInvalid, "nonzero check rejects zero");

    // Protocol errors
    new_job();
    arm(CheckEqual, 1'b0, StatusPointInvalid);
    close_check();
    expect_that(error && status == StatusFault, "a check that saw no compare gives FAULT");

    new_job();
    flag(1'b1, 1'b0, 1'b0);
    @(negedge clk);
    expect_that(error && status == StatusFault, "a compare with no check armed gives FAULT");

    new_job();
    close_check();
    expect_that(error && status == StatusFault, "closing with no check armed gives FAULT");

    // Signature compare sequences
    compare_case(1'b0, 1'b1, 0, 8'h00, 8'h00, 1'b0, 1'b1, "X = r Z with no pair");
    compare_case(1'b0, 1'b0, 0, 8'h00, 8'h00, 1'b0, 1'b0, "X != r Z with no pair");
    compare_case(1'b1, 1'b1, 1, 8'h01, 8'h01, 1'b0, 1'b0, "Z = 0");
    compare_case(1'b0, 1'b0, 1, 8'h01, 8'h01, 1'b0, 1'b1, "X = (r + n) Z in range");
    compare_case(1'b0, 1'b0, 1, 8'h00, 8'h01, 1'b0, 1'b0, "X = (r + n) Z out of range");
    compare_case(1'b0, 1'b0, 3, 8'h03, 8'h02, 1'b0, 1'b1, "X = (r + 2 n) Z");
    compare_case(1'b0, 1'b0, 3, 8'h03, 8'h04, 1'b0, 1'b0, "X = (r + 3 n) Z beyond p");
    compare_case(1'b0, 1'b1, 2, 8'h03, 8'h00, 1'b1, 1'b0, "a pair cut short");

    // Pair checks: both equal, identity and not identity, and the compare count
    pair_case(CheckEqualPair, 2, 3'b011, 3'b000, StatusOk, "both equal");
    pair_case(CheckEqualPair, 2, 3'b010, 3'b000, StatusSigInvalid, "first unequal");
    pair_case(CheckEqualPair, 2, 3'b001, 3'b000, StatusSigInvalid, "second unequal");
    pair_case(CheckEqualPair, 1, 3'b001, 3'b000, StatusFault, "one compare of a pair");
    pair_case(CheckEqualPair, 3, 3'b111, 3'b000, StatusFault, "three compares of a pair");
    pair_case(CheckIdentity, 2, 3'b010, 3'b001, StatusOk, "X zero and Y = Z");
    pair_case(CheckIdentity, 2, 3'b011, 3'b000, StatusSigInvalid, "X not zero");
    pair_case(CheckIdentity, 2, 3'b000, 3'b011, StatusSigInvalid, "Y not Z");
    pair_case(CheckIdentity, 1, 3'b000, 3'b001, StatusFault, "identity with one compare");
    pair_case(CheckNotIdentity, 2, 3'b010, 3'b001, StatusSigInvalid, "the identity");
    pair_case(CheckNotIdentity, 2, 3'b010, 3'b000, StatusOk, "X not zero with Y = Z");
    pair_case(CheckNotIdentity, 2, 3'b001, 3'b011, StatusOk, "X zero with Y not Z");
    pair_case(CheckNotIdentity, 0, 3'b000, 3'b000, StatusFault, "no compare");
    pair_case(CheckNotIdentity, 3, 3'b010, 3'b000, StatusFault, "three compares");

    // Failures from ipk_proto, faults, and the first status sticking
    new_job();
    @(negedge clk);
    fail_valid  = 1'b1;
    fail_status = StatusSigInvalid;
    @(negedge clk);
    fail_status = StatusPointInvalid;
    @(negedge clk);
    fail_valid = 1'b0;
    @(negedge clk);
    expect_that(error && status == StatusSigInvalid, "first failure sticks");
    seq_fault = 1'b1;
    @(negedge clk);
    seq_fault = 1'b0;
    @(negedge clk);
    expect_that(status == StatusSigInvalid, "a later fault keeps the first status");

    new_job();
    expect_that(!error && status == StatusOk, "clear at job start");
    seq_fault = 1'b1;
    @(negedge clk);
    seq_fault = 1'b0;
    @(negedge clk);
    expect_that(error && status == StatusFault, "sequencer fault gives FAULT");

    new_job();
    proto_parity_error = 1'b1;
    @(negedge clk);
    proto_parity_error = 1'b0;
    @(negedge clk);
    expect_that(error && status == StatusFault, "controller parity error gives FAULT");

    // Reset in the middle of a check, then a check in the first cycles after it
    new_job();
    arm(CheckEqual, 1'b0, StatusPointInvalid);
    flag(1'b0, 1'b0, 1'b0);
    rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    expect_that(!error && status == StatusOk, "reset clears a failing check");
    arm(CheckEqual, 1'b0, StatusPointInvalid);
    flag(1'b1, 1'b0, 1'b0);
    close_check();
    expect_that(!error, "check right after reset passes");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "check unit test failed");
    end
    $finish;
  end

endmodule
