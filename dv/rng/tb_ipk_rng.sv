// ipk_rng testbench: pairing, discard on health failure, refill, fairness and resets
module tb_ipk_rng;
  import ipk_pkg::*;

  localparam int unsigned Cores = IpkCfg.num_cores;
  localparam int unsigned RefillWords = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  longint unsigned rng_state = 64'h7f4a_7c15_9e37_79b9;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned pick(int unsigned range);
    return int'(next_random() % 64'(range));
  endfunction

  function automatic bit chance(int unsigned percent);
    return pick(100) < percent;
  endfunction

  int unsigned passed = 0;
  int unsigned failed = 0;

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // DUT
  logic ent_valid;
  logic ent_ready;
  logic [31:0] ent_data;
  logic health_fail;
  logic [Cores-1:0] rng_valid;
  logic [Cores-1:0] rng_ready;
  rng_rsp_t [Cores-1:0] rng;
  logic entropy_fail;

  ipk_rng u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .ent_valid_i      (ent_valid),
      .ent_ready_o      (ent_ready),
      .ent_data_i       (ent_data),
      .ent_health_fail_i(health_fail),
      .rng_valid_o      (rng_valid),
      .rng_ready_i      (rng_ready),
      .rng_o            (rng),
      .entropy_fail_o   (entropy_fail)
  );

  // Source words are numbered, so every delivered word names the two words it came from
  int unsigned source_count = 0;

  function automatic logic [31:0] source_word(int unsigned number);
    return number ^ 32'h5a00_0000;
  endfunction

  // Model: pairs formed since the last discard, not yet delivered
  longint unsigned available[word_t];
  bit half_pending = 1'b0;
  logic [31:0] half_word;
  longint unsigned pair_count = 0;
  longint unsigned last_pair[Cores];
  int unsigned delivered[Cores];
  bit model_failing = 1'b0;
  int unsigned words_since_fall = 0;
  int unsigned accepted_total = 0;
  int unsigned discards = 0;
  bit ready_dropped = 1'b0;

  int unsigned source_percent = 60;
  int unsigned ready_percent = 50;
  bit source_in_reset = 1'b0;
  int unsigned cycles_out_of_reset = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      check(!ent_ready && rng_valid == '0, "no transfer during reset");
      available.delete();
      half_pending = 1'b0;
      model_failing = 1'b0;
      words_since_fall = 0;
      for (int core = 0; core < Cores; core++) last_pair[core] = 0;
      cycles_out_of_reset = 0;
    end else begin
      // Failure state against the model. The port opens in the second cycle after reset.
      check(entropy_fail == (health_fail || model_failing), $sformatf(
            "failure state %0d, expected %0d", entropy_fail, health_fail || model_failing));
      if (cycles_out_of_reset == 0) check(!ent_ready, "port closed in the first cycle after reset");
      else if (health_fail) check(ent_ready, "port drains during a failure");
      cycles_out_of_reset++;
      if (!ent_ready) ready_dropped = 1'b1;

      // Deliveries
      for (int core = 0; core < Cores; core++) begin
        if (rng_valid[core] && rng_ready[core]) begin
          check(!entropy_fail, "no word served in the failure state");
          if (available.exists(rng[core].data)) begin
            check(available[rng[core].data] > last_pair[core], "words reach a core in order");
            last_pair[core] = available[rng[core].data];
            available.delete(rng[core].data);
            passed++;
          end else begin
            check(1'b0, $sformatf("core %0d got %h, not a live pair", core, rng[core].data));
          end
          delivered[core]++;
        end
      end

      // Intake
      if (health_fail) begin
        if (available.size() > 0 || half_pending) discards++;
        available.delete();
        half_pending = 1'b0;
        model_failing = 1'b1;
        words_since_fall = 0;
      end else begin
        if (model_failing && words_since_fall >= RefillWords) model_failing = 1'b0;
        if (ent_valid && ent_ready) begin
          accepted_total++;
          words_since_fall++;
          if (half_pending) begin
            pair_count++;
            available[{ent_data, half_word}] = pair_count;
            half_pending = 1'b0;
          end else begin
            half_word = ent_data;
            half_pending = 1'b1;
          end
        end
      end
    end
  end

  // Source and core drivers
  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid <= source_in_reset;
      rng_ready <= '0;
    end else begin
      if (ent_valid && ent_ready) source_count++;
      if (!ent_valid || ent_ready) begin
        ent_valid <= chance(source_percent);
        ent_data  <= source_word(source_count + ((ent_valid && ent_ready) ? 1 : 0));
      end
      for (int core = 0; core < Cores; core++) rng_ready[core] <= chance(ready_percent);
    end
  end

  final $display("%0d passed, %0d failed", passed, failed);

  task automatic pulse_failure(int unsigned length);
    @(negedge clk);
    health_fail = 1'b1;
    repeat (length) @(negedge clk);
    health_fail = 1'b0;
  endtask

  initial begin
    int unsigned low;
    int unsigned high;
    int unsigned earlier[Cores];

    health_fail = 1'b0;
    ent_data = '0;
    for (int core = 0; core < Cores; core++) delivered[core] = 0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    check(!entropy_fail, "no failure state after reset with the flag low");

    // Fairness with every core asking all the time
    source_percent = 100;
    ready_percent  = 100;
    repeat (100) @(posedge clk);
    foreach (earlier[core]) earlier[core] = delivered[core];
    repeat (2000) @(posedge clk);
    low  = 32'hffff_ffff;
    high = 0;
    for (int core = 0; core < Cores; core++) begin
      automatic int unsigned count = delivered[core] - earlier[core];
      if (count < low) low = count;
      if (count > high) high = count;
    end
    check(high - low <= 1 && low > 200, $sformatf("round-robin fairness (%0d to %0d)", low, high));

    // Back-pressure on the entropy port once the buffer is full
    ready_percent = 0;
    ready_dropped = 1'b0;
    repeat (100) @(posedge clk);
    check(ready_dropped, "entropy port stalls when the buffer is full");

    // Health failures mid-stream, short and long, with random traffic
    ready_percent  = 40;
    source_percent = 70;
    repeat (200) @(posedge clk);
    pulse_failure(1);
    repeat (300) @(posedge clk);
    pulse_failure(25);
    check(entropy_fail, "failure state holds after the flag falls");
    repeat (400) @(posedge clk);
    check(!entropy_fail, "failure state clears after the refill");
    for (int round = 0; round < 60; round++) begin
      repeat (pick(400)) @(posedge clk);
      ready_percent  = pick(100);
      source_percent = 10 + pick(90);
      pulse_failure(1 + pick(40));
    end
    repeat (500) @(posedge clk);

    // Reset in the middle of traffic, source and cores active in the first cycle after it
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    ent_valid = 1'b1;
    ready_percent = 100;
    repeat (2000) @(posedge clk);
    pulse_failure(3);
    repeat (500) @(posedge clk);

    // Flag high before, during and after a reset, with the source valid throughout. The flag
    // shows in the failure state from the start, the port stays closed in the first cycle
    // after reset and drains from the second, and the state clears after the refill.
    @(negedge clk);
    source_in_reset = 1'b1;
    health_fail = 1'b1;
    repeat (5) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(entropy_fail, "failure state shows the flag during reset");
    rst_n = 1'b1;
    ent_valid = 1'b1;
    repeat (20) @(negedge clk);
    check(entropy_fail && ent_ready, "port drains the flagged source after reset");
    health_fail = 1'b0;
    source_in_reset = 1'b0;
    repeat (10) @(negedge clk);
    check(entropy_fail, "failure state holds until the refill after reset");
    repeat (200) @(negedge clk);
    check(!entropy_fail, "failure state clears after the refill after reset");
    foreach (earlier[core]) earlier[core] = delivered[core];
    repeat (200) @(negedge clk);
    for (int core = 0; core < Cores; core++) begin
      check(delivered[core] > earlier[core], $sformatf("core %0d served after the refill", core));
    end

    $display("accepted %0d source words, %0d pairs, %0d discards, delivered %0d %0d %0d %0d",
             accepted_total, pair_count, discards, delivered[0], delivered[1], delivered[2],
             delivered[3]);
    check(discards > 30, "failures discarded buffered words");
    $finish;
  end

endmodule
