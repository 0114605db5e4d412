// ipk_keys testbench: slot policy model, sweeps, zeroize during reads and resets
module tb_ipk_keys;
  import ipk_pkg::*;

  localparam int unsigned Cores = IpkCfg.num_cores;
  localparam int unsigned Slots = IpkCfg.num_key_slots;
  localparam int unsigned TimeoutCycles = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Deterministic generator
  longint unsigned rng_state = 64'h0ddb_1a5e_5bad_5eed;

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
  logic [Cores-1:0] req_valid;
  logic [Cores-1:0] req_ready;
  key_req_t [Cores-1:0] req;
  logic [Cores-1:0] rsp_valid;
  key_rsp_t [Cores-1:0] rsp;
  logic reserve_valid;
  logic reserve_ready;
  key_reserve_t reserve;
  logic grant_valid;
  logic grant_denied;
  key_generation_t grant_generation;
  logic zeroize_valid;
  key_zeroize_t zeroize;
  logic zeroize_random;
  key_zeroize_t zeroize_random_cmd;
  logic zeroize_directed = 1'b0;
  key_zeroize_t zeroize_directed_cmd;

  assign zeroize_valid = zeroize_random || zeroize_directed;
  assign zeroize = zeroize_directed ? zeroize_directed_cmd : zeroize_random_cmd;
  key_meta_t [Slots-1:0] meta;
  logic sweep;

  ipk_keys u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .reserve_valid_i   (reserve_valid),
      .reserve_ready_o   (reserve_ready),
      .reserve_i         (reserve),
      .grant_valid_o     (grant_valid),
      .grant_denied_o    (grant_denied),
      .grant_generation_o(grant_generation),
      .zeroize_valid_i   (zeroize_valid),
      .zeroize_i         (zeroize),
      .meta_o            (meta),
      .sweep_o           (sweep)
  );

  // Drivers, one per requester
  logic core_valid[Cores];
  key_req_t core_req[Cores];

  always_comb begin
    for (int core = 0; core < Cores; core++) begin
      req_valid[core] = core_valid[core];
      req[core] = core_req[core];
    end
  end

  // Reference model, written from the slot rules
  typedef struct {
    bit valid;
    bit pending;
    context_id_t owner;
    curve_id_e curve;
    key_usage_t usage;
    key_generation_t generation;
    bit writer_live;
    int unsigned writer;
    word_t words[16];
  } model_slot_t;

  typedef struct {
    bit valid;
    key_rsp_t rsp;
  } expect_t;

  model_slot_t model[Slots];
  expect_t core_expect[Cores][$];
  expect_t grant_expect[$];

  function automatic void model_clear(int unsigned slot, bit keep_generation);
    key_generation_t generation = model[slot].generation;
    model[slot].valid = 1'b0;
    model[slot].pending = 1'b0;
    model[slot].owner = '0;
    model[slot].curve = CurveLoaded;
    model[slot].usage = '0;
    model[slot].writer_live = 1'b0;
    model[slot].writer = 0;
    foreach (model[slot].words[word]) model[slot].words[word] = '0;
    model[slot].generation = keep_generation ? generation + 1'b1 : '0;
  endfunction

  function automatic void model_reset();
    for (int slot = 0; slot < Slots; slot++) model_clear(slot, 1'b0);
    for (int core = 0; core < Cores; core++) core_expect[core].delete();
    grant_expect.delete();
  endfunction

  function automatic key_rsp_t model_core(int unsigned core, key_req_t request);
    key_rsp_t answer = '0;
    model_slot_t slot = model[request.slot];
    bit writer = slot.writer_live && slot.writer == core;
    answer.denied = 1'b1;
    case (request.op)
      KeyRead: begin
        bit usage_ok = request.usage != '0 && (request.usage & ~slot.usage) == '0;
        answer.stale = slot.generation != request.generation;
        if (slot.valid && !slot.pending && slot.owner == request.context_id &&
            slot.curve == request.curve && usage_ok && !answer.stale && request.word < 9) begin
          answer.denied = 1'b0;
          answer.data   = slot.words[request.word];
        end
      end
      KeyWrite: begin
        if (writer && slot.pending && slot.owner == request.context_id && request.word < 9) begin
          answer.denied = 1'b0;
          model[request.slot].words[request.word] = request.data;
        end
      end
      KeyCommit: begin
        if (writer && slot.pending) begin
          answer.denied = 1'b0;
          model[request.slot].valid = 1'b1;
          model[request.slot].pending = 1'b0;
          model[request.slot].generation++;
        end
      end
      default: ;
    endcase
    return answer;
  endfunction

  function automatic void model_reserve(key_reserve_t request);
    model_slot_t slot = model[request.slot];
    if (request.wipe) begin
      if (slot.writer_live && slot.writer == int'(request.core))
        model_clear(int'(request.slot), 1'b1);
    end else begin
      expect_t grant;
      bit allowed = !(slot.valid || slot.pending) || slot.owner == request.context_id;
      grant.valid = 1'b1;
      grant.rsp.denied = !allowed;
      if (allowed) begin
        model[request.slot].valid   = 1'b0;
        model[request.slot].pending = 1'b1;
        model[request.slot].owner   = request.context_id;
        model[request.slot].curve   = request.curve;
        model[request.slot].usage   = request.usage;
        model[request.slot].generation++;
        model[request.slot].writer_live = 1'b1;
        model[request.slot].writer = int'(request.core);
      end
      grant.rsp.data = 64'(model[request.slot].generation);
      grant_expect.push_back(grant);
    end
  endfunction

  // Scoreboard, evaluated on the values before each edge
  longint unsigned cycle = 0;
  int unsigned reads_granted = 0;
  int unsigned reads_stale = 0;
  int unsigned denials = 0;
  int unsigned reserve_denials = 0;
  int unsigned sweeps_seen = 0;
  bit sweep_before = 1'b0;
  expect_t core_pipe[2][Cores];
  expect_t grant_pipe;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      check(req_ready == '0 && !reserve_ready && rsp_valid == '0 && !grant_valid,
            "no transfer during reset");
      model_reset();
      core_pipe[0] = '{default: '{valid: 1'b0, rsp: '0}};
      core_pipe[1] = '{default: '{valid: 1'b0, rsp: '0}};
      grant_pipe   = '{valid: 1'b0, rsp: '0};
    end else begin
      automatic int unsigned taken = 0;

      // Metadata view against the model
      for (int slot = 0; slot < Slots; slot++) begin
        check(
            meta[slot].valid == model[slot].valid && meta[slot].pending == model[slot].pending &&
              meta[slot].owner == model[slot].owner && meta[slot].curve == model[slot].curve &&
              meta[slot].usage == model[slot].usage &&
              meta[slot].generation == model[slot].generation,
            $sformatf("metadata of slot %0d", slot));
      end

      // Answers due this cycle
      for (int core = 0; core < Cores; core++) begin
        check(rsp_valid[core] == core_pipe[1][core].valid, $sformatf("core %0d answer timing", core
              ));
        if (rsp_valid[core] && core_pipe[1][core].valid) begin
          check(rsp[core] == core_pipe[1][core].rsp, $sformatf(
                "core %0d answer %p, expected %p", core, rsp[core], core_pipe[1][core].rsp));
        end
        if (!rsp_valid[core]) check(rsp[core].data == '0, "no key data without an answer");
      end
      if (!u_dut.answer_valid)
        check(u_dut.answer.data == '0, "answer register cleared between answers");
      check(grant_valid == grant_pipe.valid, "grant timing");
      if (grant_valid && grant_pipe.valid) begin
        check(
            grant_denied == grant_pipe.rsp.denied &&
              grant_generation == key_generation_t'(grant_pipe.rsp.data),
            "grant answer");
        if (grant_denied) reserve_denials++;
      end
      core_pipe[1] = core_pipe[0];
      core_pipe[0] = '{default: '{valid: 1'b0, rsp: '0}};
      grant_pipe   = '{valid: 1'b0, rsp: '0};

      // Requests taken at this edge, then the zeroize
      if (reserve_valid && reserve_ready) begin
        taken++;
        model_reserve(reserve);
        if (!reserve.wipe) grant_pipe = grant_expect.pop_front();
      end
      for (int core = 0; core < Cores; core++) begin
        if (req_valid[core] && req_ready[core]) begin
          automatic key_rsp_t answer = model_core(core, req[core]);
          taken++;
          core_pipe[0][core] = '{valid: 1'b1, rsp: answer};
          if (req[core].op == KeyRead && !answer.denied) reads_granted++;
          if (answer.stale) reads_stale++;
          if (answer.denied) denials++;
        end
      end
      check(taken <= 1, "one request a cycle");
      check(!(sweep && taken != 0), "no request taken while a sweep runs");
      if (zeroize_valid) begin
        for (int slot = 0; slot < Slots; slot++) begin
          if (zeroize.all || zeroize.slot == key_slot_t'(slot)) model_clear(slot, 1'b1);
        end
      end
      if (sweep && !sweep_before) sweeps_seen++;
      sweep_before = sweep;
    end
  end

  // Requester tasks
  task automatic core_access(int unsigned core, key_req_t request);
    core_req[core]   <= request;
    core_valid[core] <= 1'b1;
    do @(posedge clk); while (rst_n && !req_ready[core]);
    core_valid[core] <= 1'b0;
  endtask

  task automatic wait_core_answer(int unsigned core, output key_rsp_t answer);
    longint unsigned start = cycle;
    do @(posedge clk); while (rst_n && !rsp_valid[core] && cycle - start < 100);
    answer = rsp[core];
  endtask

  bit reserve_busy = 1'b0;

  // Reserve through the scheduler port and wait for its grant
  task automatic reserve_slot(key_reserve_t request, output bit granted,
                              output key_generation_t generation);
    while (reserve_busy) @(posedge clk);
    reserve_busy = 1'b1;
    reserve <= request;
    reserve_valid <= 1'b1;
    do @(posedge clk); while (rst_n && !reserve_ready);
    reserve_valid <= 1'b0;
    @(posedge clk);
    granted = rst_n && grant_valid && !grant_denied;
    generation = grant_generation;
    reserve_busy = 1'b0;
  endtask

  task automatic sched_wipe(int unsigned slot, int unsigned core);
    key_reserve_t request = '0;
    while (reserve_busy) @(posedge clk);
    reserve_busy = 1'b1;
    request.wipe = 1'b1;
    request.slot = key_slot_t'(slot);
    request.core = 2'(core);
    reserve <= request;
    reserve_valid <= 1'b1;
    do @(posedge clk); while (rst_n && !reserve_ready);
    reserve_valid <= 1'b0;
    // A request raised in this time step by the next caller could lose to the clear
    @(posedge clk);
    reserve_busy = 1'b0;
  endtask

  function automatic key_req_t make_request(
      key_op_e op, int unsigned slot, int unsigned word, int unsigned context_id, curve_id_e curve,
      key_usage_t usage, key_generation_t generation, word_t data);
    key_req_t request;
    request.op = op;
    request.slot = key_slot_t'(slot);
    request.word = word_count_t'(word);
    request.context_id = context_id_t'(context_id);
    request.curve = curve;
    request.usage = usage;
    request.generation = generation;
    request.data = data;
    return request;
  endfunction

  function automatic key_reserve_t make_reserve(int unsigned slot, int unsigned context_id,
                                                curve_id_e curve, key_usage_t usage,
                                                int unsigned core);
    key_reserve_t request = '0;
    request.slot = key_slot_t'(slot);
    request.context_id = context_id_t'(context_id);
    request.curve = curve;
    request.usage = usage;
    request.core = 2'(core);
    return request;
  endfunction

  function automatic word_t key_word(int unsigned slot, int unsigned word, int unsigned salt);
    return {16'(salt), 8'(slot), 8'(word), 32'hc0de_0000 ^ 32'(salt * 977)};
  endfunction

  // Write a whole key as the writer core, then commit it, or fail and have the scheduler
  // wipe the slot
  task automatic write_key(int unsigned core, int unsigned slot, int unsigned context_id,
                           bit commit, int unsigned salt);
    for (int word = 0; word < 9; word++) begin
      core_access(core, make_request(
                  KeyWrite, slot, word, context_id, CurveLoaded, '0, '0, key_word(slot, word, salt)
                  ));
      if (!rst_n) return;
    end
    if (commit) begin
      core_access(core, make_request(KeyCommit, slot, 0, context_id, CurveLoaded, '0, '0, '0));
    end else begin
      sched_wipe(slot, core);
    end
  endtask

  // Read a whole key with random gaps, as a reader holding the generation seen at dispatch
  task automatic read_key(int unsigned core, int unsigned slot, int unsigned context_id,
                          curve_id_e curve, key_usage_t usage, key_generation_t generation,
                          int unsigned gap_percent);
    for (int word = 0; word < 9; word++) begin
      core_access(core, make_request(KeyRead, slot, word, context_id, curve, usage, generation, '0
                  ));
      if (!rst_n) return;
      while (chance(gap_percent)) @(posedge clk);
    end
  endtask

  // Random traffic
  bit traffic_on = 1'b0;
  curve_id_e curves[3] = '{CurveP256, CurveP224, CurveB233};

  task automatic core_agent(int unsigned core);
    forever begin
      if (!traffic_on || !rst_n) begin
        @(posedge clk);
      end else begin
        int unsigned slot = pick(6);
        int unsigned context_id = pick(3);
        if (chance(35)) begin
          bit granted;
          key_generation_t generation;
          key_usage_t usage = key_usage_t'(1 + pick(3));
          reserve_slot(make_reserve(slot, context_id, curves[pick(3)], usage, core), granted,
                       generation);
          if (granted) begin
            if (chance(10)) begin
              sched_wipe(slot, core);
            end else begin
              write_key(core, slot, context_id, chance(80), pick(65536));
            end
          end
        end else begin
          // Mostly the reader of a matching job, sometimes a wrong one
          model_slot_t view = model[slot];
          key_usage_t usage = chance(50) ? 2'b01 : 2'b10;
          curve_id_e curve = chance(90) ? view.curve : curves[pick(3)];
          key_generation_t generation = chance(90) ? view.generation : key_generation_t'(pick(256));
          if (chance(85)) context_id = int'(view.owner);
          read_key(core, slot, context_id, curve, usage, generation, 30);
        end
        repeat (pick(4)) @(posedge clk);
      end
    end
  endtask

  int unsigned zeroize_percent = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      zeroize_random <= 1'b0;
    end else begin
      zeroize_random <= traffic_on && pick(1000) < zeroize_percent;
      zeroize_random_cmd.all <= chance(10);
      zeroize_random_cmd.slot <= key_slot_t'(pick(6));
    end
  end

  final $display("%0d passed, %0d failed", passed, failed);

  // Directed sequences, then random traffic
  initial begin
    key_rsp_t answer;
    bit granted;
    key_generation_t generation;
    longint unsigned start;
    longint unsigned sweep_end;

    for (int core = 0; core < Cores; core++) begin
      core_valid[core] = 1'b0;
      core_req[core]   = '0;
    end
    reserve_valid = 1'b0;
    reserve = '0;
    zeroize_directed_cmd = '0;
    zeroize_random_cmd = '0;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);

    // Requests raised at the last reset edge wait for the reset sweep
    core_req[0] <= make_request(KeyRead, 3, 0, 1, CurveP256, 2'b01, '0, '0);
    core_valid[0] <= 1'b1;
    reserve <= make_reserve(5, 2, CurveP256, 2'b01, 1);
    reserve_valid <= 1'b1;
    @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    start = cycle;
    check(sweep, "sweep runs after reset");
    fork
      begin
        do @(posedge clk); while (!req_ready[0]);
        core_valid[0] <= 1'b0;
      end
      begin
        do @(posedge clk); while (!reserve_ready);
        reserve_valid <= 1'b0;
        sweep_end = cycle;
        @(posedge clk);
        check(grant_valid && !grant_denied && grant_generation == 8'd1, "first grant after reset");
      end
    join
    check(sweep_end - start >= 512, $sformatf(
          "reset sweep covers the RAM (%0d cycles)", sweep_end - start));

    // Key load right after the sweep, then read back
    write_key(1, 5, 2, 1'b1, 1);
    @(negedge clk);
    check(meta[5].valid && !meta[5].pending && meta[5].generation == 8'd2, "slot 5 committed");
    read_key(2, 5, 2, CurveP256, 2'b01, 8'd2, 0);
    repeat (4) @(posedge clk);

    // Another context can neither reserve nor read the slot
    reserve_slot(make_reserve(5, 3, CurveP256, 2'b01, 0), granted, generation);
    check(!granted && generation == 8'd2, "other context denied, slot unchanged");
    read_key(0, 5, 3, CurveP256, 2'b01, 8'd2, 0);
    read_key(0, 5, 2, CurveP224, 2'b01, 8'd2, 0);
    read_key(0, 5, 2, CurveP256, 2'b10, 8'd2, 0);
    read_key(3, 5, 2, CurveP256, 2'b01, 8'd2, 0);

    // A pending slot: readers and other cores are denied, the writer goes ahead
    reserve_slot(make_reserve(6, 4, CurveB233, 2'b11, 3), granted, generation);
    check(granted, "slot 6 reserved");
    read_key(1, 6, 4, CurveB233, 2'b10, generation, 0);
    core_access(0, make_request(KeyWrite, 6, 0, 4, CurveLoaded, '0, '0, 64'hbad));
    core_access(0, make_request(KeyCommit, 6, 0, 4, CurveLoaded, '0, '0, '0));
    // The cores have no wipe, so the fourth op code is refused even from the writer
    core_access(3, make_request(key_op_e'(2'd3), 6, 0, 4, CurveLoaded, '0, '0, '0));
    wait_core_answer(3, answer);
    check(answer.denied && answer.data == '0, "unused op code refused");
    @(negedge clk);
    check(meta[6].pending && !meta[6].valid && meta[6].generation == generation,
          "unused op code leaves the slot pending");
    write_key(3, 6, 4, 1'b1, 2);
    read_key(1, 6, 4, CurveB233, 2'b10, meta[6].generation, 0);

    // The same context may replace its own key
    reserve_slot(make_reserve(6, 4, CurveB233, 2'b01, 2), granted, generation);
    check(granted, "same context may replace its key");
    write_key(2, 6, 4, 1'b1, 3);
    read_key(1, 6, 4, CurveB233, 2'b01, meta[6].generation, 0);

    // The scheduler wipes the slot of a failed writer, and of one that committed
    reserve_slot(make_reserve(7, 1, CurveP224, 2'b10, 0), granted, generation);
    write_key(0, 7, 1, 1'b0, 4);
    repeat (24) @(posedge clk);
    check(!meta[7].valid && !meta[7].pending, "wiped slot is empty");
    reserve_slot(make_reserve(7, 1, CurveP224, 2'b10, 0), granted, generation);
    write_key(0, 7, 1, 1'b1, 5);
    sched_wipe(7, 1);
    sched_wipe(7, 0);
    repeat (24) @(posedge clk);
    check(!meta[7].valid, "scheduler wipe of a committed key");
    reserve_slot(make_reserve(7, 1, CurveP224, 2'b10, 0), granted, generation);
    write_key(0, 7, 1, 1'b1, 6);
    for (int word = 0; word < 9; word++) begin
      core_access(2, make_request(KeyRead, 7, word, 1, CurveP224, 2'b10, meta[7].generation, '0));
    end

    // Zeroize in the middle of a read: the rest of the read is stale
    generation = meta[5].generation;
    for (int word = 0; word < 4; word++) begin
      core_access(2, make_request(KeyRead, 5, word, 2, CurveP256, 2'b01, generation, '0));
    end
    @(negedge clk);
    zeroize_directed = 1'b1;
    zeroize_directed_cmd.all = 1'b0;
    zeroize_directed_cmd.slot = 5;
    @(negedge clk);
    zeroize_directed = 1'b0;
    check(sweep && !meta[5].valid && meta[5].generation == generation + 1'b1,
          "zeroize clears the slot at the next edge");
    start = cycle;
    core_access(2, make_request(KeyRead, 5, 4, 2, CurveP256, 2'b01, generation, '0));
    wait_core_answer(2, answer);
    check(answer.stale && answer.denied && answer.data == '0, "read after zeroize is stale");
    check(cycle - start >= 16, "request waits for the slot sweep");
    check(!sweep, "slot sweep over");

    // A reservation raised while its own slot is swept after a zeroize waits, stays on the port
    // unchanged, and is granted the empty slot when the sweep ends
    reserve_slot(make_reserve(10, 6, CurveP256, 2'b01, 1), granted, generation);
    write_key(1, 10, 6, 1'b1, 50);
    @(negedge clk);
    check(meta[10].valid, "slot 10 committed before its zeroize");
    generation = meta[10].generation;
    zeroize_directed = 1'b1;
    zeroize_directed_cmd.all = 1'b0;
    zeroize_directed_cmd.slot = 10;
    @(negedge clk);
    zeroize_directed = 1'b0;
    reserve <= make_reserve(10, 7, CurveB233, 2'b10, 2);
    reserve_valid <= 1'b1;
    #1;
    check(!reserve_ready && sweep && !meta[10].valid && !meta[10].pending,
          "reservation waits while its slot is swept");
    start = cycle;
    do @(posedge clk); while (!reserve_ready);
    reserve_valid <= 1'b0;
    check(cycle - start >= 15 && !sweep, $sformatf(
          "reservation taken after the sweep of its slot (%0d cycles)", cycle - start));
    @(posedge clk);
    check(grant_valid && !grant_denied && grant_generation == generation + 8'd2,
          "reservation after the sweep granted the empty slot");
    @(negedge clk);
    check(meta[10].pending && meta[10].owner == 4'd7 && meta[10].curve == CurveB233,
          "slot 10 pending for the writer that waited");
    write_key(2, 10, 7, 1'b1, 51);
    read_key(0, 10, 7, CurveB233, 2'b10, meta[10].generation, 0);

    // Zeroize before each word of a read: that word and the rest are stale
    for (int cut = 0; cut < 9; cut++) begin
      reserve_slot(make_reserve(9, 5, CurveB233, 2'b10, 3), granted, generation);
      write_key(3, 9, 5, 1'b1, 100 + cut);
      @(negedge clk);
      generation = meta[9].generation;
      for (int word = 0; word < 9; word++) begin
        if (word == cut) begin
          @(negedge clk);
          zeroize_directed = 1'b1;
          zeroize_directed_cmd.all = 1'b0;
          zeroize_directed_cmd.slot = 9;
          @(negedge clk);
          zeroize_directed = 1'b0;
        end
        core_access(0, make_request(KeyRead, 9, word, 5, CurveB233, 2'b10, generation, '0));
        wait_core_answer(0, answer);
        check(answer.stale == (word >= cut), $sformatf("zeroize before word %0d", cut));
      end
    end

    // Zeroize of all slots blocks every requester for the whole sweep
    @(negedge clk);
    zeroize_directed = 1'b1;
    zeroize_directed_cmd.all = 1'b1;
    @(negedge clk);
    zeroize_directed = 1'b0;
    start = cycle;
    core_access(1, make_request(KeyRead, 6, 0, 4, CurveB233, 2'b01, meta[6].generation, '0));
    check(cycle - start >= 512, $sformatf("zeroize of all slots sweeps the RAM (%0d)", cycle - start
          ));
    for (int slot = 0; slot < Slots; slot++) begin
      if (meta[slot].valid || meta[slot].pending) check(1'b0, "slot left after zeroize all");
    end

    // Random traffic with zeroizes
    zeroize_percent = 4;
    traffic_on = 1'b1;
    repeat (30000) @(posedge clk);

    // Reset in the middle of traffic, then traffic again, with a zeroize during the reset sweep
    #2 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (100) @(negedge clk);
    check(sweep, "reset sweep still running");
    zeroize_directed = 1'b1;
    zeroize_directed_cmd.all = 1'b0;
    zeroize_directed_cmd.slot = 2;
    @(negedge clk);
    zeroize_directed = 1'b0;
    check(sweep && meta[2].generation == 8'd1, "zeroize merges into the reset sweep");
    repeat (20000) @(posedge clk);
    traffic_on = 1'b0;
    repeat (200) @(posedge clk);

    $display("reads granted %0d, stale %0d, denied %0d, reservations denied %0d, sweeps %0d",
             reads_granted, reads_stale, denials, reserve_denials, sweeps_seen);
    check(
        reads_granted > 1000 && reads_stale > 20 && denials > 1000 && reserve_denials > 20 &&
          sweeps_seen > 20,
        "random traffic reaches every outcome");
    $finish;
  end

  initial begin
    fork
      core_agent(0);
      core_agent(1);
      core_agent(2);
      core_agent(3);
    join_none
  end

endmodule
