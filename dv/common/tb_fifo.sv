// FIFO testbench: random traffic against a queue model
module tb_fifo;
  import ipk_pkg::*;

  localparam int unsigned Depth = 5;
  localparam int unsigned Cycles = 20000;

  logic clk;
  logic rst_n;
  logic clear;
  logic push_valid;
  logic push_ready;
  word_t push_data;
  logic pop_valid;
  logic pop_ready;
  word_t pop_data;
  logic [$clog2(Depth+1)-1:0] count;

  word_t model[$];
  int unsigned errors;
  int unsigned checks;
  int unsigned seed;

  ipk_fifo #(
      .entry_t(word_t),
      .Depth  (Depth)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .clear_i     (clear),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input logic condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 10) $display("FAIL %0t %s", $time, what);
    end
  endtask

  initial begin
    seed = 32'h1f1f0001;
    void'($urandom(seed));
    rst_n = 1'b0;
    clear = 1'b0;
    push_valid = 1'b0;
    pop_ready = 1'b0;
    push_data = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Drive between edges
      push_valid = ($urandom % 3) != 0;
      pop_ready = ($urandom % 4) != 0;
      push_data = {$urandom, $urandom};
      clear = ($urandom % 997) == 0;
      #1;
      check(count == model.size(), "count matches model");
      check(pop_valid == (model.size() != 0), "pop_valid matches model");
      check(push_ready == (model.size() != Depth), "push_ready matches model");
      if (pop_valid) check(pop_data == model[0], "head data matches model");
      @(posedge clk);
      if (clear) begin
        model.delete();
      end else begin
        if (pop_valid && pop_ready) void'(model.pop_front());
        if (push_valid && push_ready) model.push_back(push_data);
      end
      // Reset in mid-traffic
      if (cycle == Cycles / 2) begin
        #2 rst_n = 1'b0;
        model.delete();
        #1 check(!pop_valid && count == 0, "empty during reset");
        check(push_ready, "ready during reset reflects empty storage");
        @(posedge clk);
        #1 rst_n = 1'b1;
      end
      #1;
    end
    $display("%0d passed, %0d failed", checks - errors, errors);
    if (errors != 0) $fatal(1, "fifo test failed");
    $finish;
  end
endmodule
