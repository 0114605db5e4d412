// Ring arbiter testbench: grants against a model of the arbitration rules
module tb_sched_arb;
  import ipk_pkg::*;

  localparam ipk_cfg_t Cfg = IpkCfg;
  localparam int unsigned NumRings = Cfg.num_rings;
  localparam int unsigned Levels = 4;

  logic clk;
  logic rst_n;
  logic [NumRings-1:0] request;
  logic [NumRings-1:0][1:0] ring_priority;
  logic [NumRings-1:0][3:0] weight;
  logic grant_valid;
  ring_id_t grant_ring;
  logic grant_ready;

  ipk_sched_arb #(
      .Cfg(Cfg)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .request_i    (request),
      .priority_i   (ring_priority),
      .weight_i     (weight),
      .grant_valid_o(grant_valid),
      .grant_ring_o (grant_ring),
      .grant_ready_i(grant_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned errors;
  int unsigned checks;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 20) $display("FAIL %0t %s", $time, what);
    end
  endtask

  // Model: one pointer per level and the grants its ring has used in the current turn
  int pointer[Levels];
  int used[Levels];
  logic turn_open[Levels];

  task automatic model_reset();
    for (int level = 0; level < Levels; level++) begin
      pointer[level] = 0;
      used[level] = 0;
      turn_open[level] = 1'b0;
    end
  endtask

  function automatic int model_grant(output int level);
    int top;
    top = -1;
    for (int ring = 0; ring < NumRings; ring++) begin
      if (request[ring] && int'(ring_priority[ring]) > top) top = int'(ring_priority[ring]);
    end
    level = top;
    if (top < 0) return -1;
    if (turn_open[top] && request[pointer[top]] && ring_priority[pointer[top]] == 2'(top) &&
        used[top] < int'(weight[pointer[top]])) begin
      return pointer[top];
    end
    for (int step = 1; step <= NumRings; step++) begin
      int ring;
      ring = (pointer[top] + step) % NumRings;
      if (request[ring] && ring_priority[ring] == 2'(top)) return ring;
    end
    return -1;
  endfunction

  task automatic model_take(int ring, int level);
    if (turn_open[level] && ring == pointer[level] && used[level] < int'(weight[ring]) &&
        request[pointer[level]]) begin
      used[level]++;
    end else begin
      pointer[level] = ring;
      used[level] = 1;
      turn_open[level] = 1'b1;
    end
  endtask

  int unsigned grants[NumRings];

  initial begin
    void'($urandom(32'h0a7b_0001));
    errors = 0;
    checks = 0;
    grant_ready = 1'b0;
    request = '0;
    for (int segment = 0; segment < 12; segment++) begin
      logic continuous;
      continuous = segment % 3 == 0;
      rst_n = 1'b0;
      model_reset();
      for (int ring = 0; ring < NumRings; ring++) begin
        ring_priority[ring] = continuous ? 2'd1 : 2'($urandom % 4);
        weight[ring] = 4'(1 + $urandom % 15);
        grants[ring] = 0;
      end
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      for (int cycle = 0; cycle < 3000; cycle++) begin
        int expected;
        int level;
        if (continuous) begin
          request = '1;
        end else if ($urandom % 8 == 0) begin
          request = NumRings'($urandom);
        end
        grant_ready = ($urandom % 4) != 0;
        #1;
        expected = model_grant(level);
        check(grant_valid == (request != '0), "grant valid follows the requests");
        if (grant_valid) begin
          check(
              int'(grant_ring) == expected, $sformatf(
              "segment %0d cycle %0d: grant %0d, expected %0d", segment, cycle, grant_ring, expected
              ));
        end
        @(posedge clk);
        if (grant_valid && grant_ready) begin
          model_take(expected, level);
          grants[expected]++;
        end
        @(negedge clk);
      end
      // With every ring of one level always requesting, shares follow the weights
      if (continuous) begin
        int total_weight;
        int total_grants;
        total_weight = 0;
        total_grants = 0;
        for (int ring = 0; ring < NumRings; ring++) begin
          total_weight += int'(weight[ring]);
          total_grants += int'(grants[ring]);
        end
        for (int ring = 0; ring < NumRings; ring++) begin
          int share;
          share = int'(grants[ring]) * total_weight;
          check(
              share >= (int'(weight[ring]) * total_grants) - int'(weight[ring]) * total_weight &&
                share <= (int'(weight[ring]) * total_grants) + int'(weight[ring]) * total_weight,
              $sformatf(
              "ring %0d share %0d of %0d with weight %0d of %0d",
              ring,
              grants[ring],
              total_grants,
              weight[ring],
              total_weight
              ));
        end
      end
    end
    $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

endmodule
