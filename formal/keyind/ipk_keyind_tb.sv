// Secret jobs on loaded two-word curves through the key-independence miter, with its
// assertions on, and each copy's result checked against its own scalar
module ipk_keyind_tb;
  import ipk_pkg::*;
  import ipk_keyind_pkg::*;

  import "DPI-C" function int kt_curve(input string name);
  import "DPI-C" function int kt_edwards_curve(input int field_bits);
  import "DPI-C" function longint kt_value_word(
    input int sel,
    input int index
  );
  import "DPI-C" function void kt_new_scalar(input int copy);
  import "DPI-C" function longint kt_scalar_word(
    input int copy,
    input int index
  );
  import "DPI-C" function longint kt_random_word();
  import "DPI-C" function longint kt_digest_word(input int index);
  import "DPI-C" function void kt_result_word(
    input int copy,
    input int index,
    input longint value
  );
  import "DPI-C" function int kt_check(
    input int op,
    input int copy
  );

  localparam int unsigned JobTimeout = 400_000;
  localparam int unsigned Words = 2;
  localparam int unsigned DigestBits = 128;
  localparam int unsigned EdwardsBits = 128;
  localparam logic [3:0] HeaderPrime = 4'd0;
  localparam logic [3:0] HeaderEdwards = 4'd2;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = !clk;

  // Public
  logic stage_wr_valid;
  logic stage_wr_bank;
  stage_addr_t stage_wr_addr;
  logic stage_rd_valid;
  stage_rd_req_t stage_rd;
  logic dispatch_valid;
  dispatch_cmd_t dispatch;
  logic done_ready;
  logic release_valid;
  logic release_bank;
  logic rng_valid;

  // Secret
  word_t stage_data[2];
  word_t key_data[2];
  word_t rng_data[2];

  control_t control_a;
  control_t control_b;

  int passed;
  int failed;
  int mismatches;
  int rows;
  int cycles;

  ipk_keyind_miter u_miter (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .stage_wr_valid_i(stage_wr_valid),
      .stage_wr_bank_i (stage_wr_bank),
      .stage_wr_addr_i (stage_wr_addr),
      .stage_rd_valid_i(stage_rd_valid),
      .stage_rd_i      (stage_rd),
      .dispatch_valid_i(dispatch_valid),
      .dispatch_i      (dispatch),
      .kill_valid_i    (1'b0),
      .kill_i          ('0),
      .done_ready_i    (done_ready),
      .release_valid_i (release_valid),
      .release_bank_i  (release_bank),
      .key_req_ready_i (1'b1),
      .key_rsp_valid_i (1'b0),
      .key_denied_i    (1'b0),
      .key_stale_i     (1'b0),
      .rng_valid_i     (rng_valid),
      .entropy_fail_i  (1'b0),
      .stage_data_a_i  (stage_data[0]),
      .stage_data_b_i  (stage_data[1]),
      .key_data_a_i    (key_data[0]),
      .key_data_b_i    (key_data[1]),
      .rng_data_a_i    (rng_data[0]),
      .rng_data_b_i    (rng_data[1]),
      .control_a_o     (control_a),
      .control_b_o     (control_b)
  );

  // Own random and key words in every cycle, and the entropy port's valid at random
  always @(negedge clk) begin
    for (int c = 0; c < 2; c++) begin
      rng_data[c] = word_t'(kt_random_word());
      key_data[c] = word_t'(kt_random_word());
    end
    rng_valid = ($urandom_range(3) != 0);
  end

  // Trace comparison and multiplier rows
  always @(posedge clk) begin
    if (rst_n) begin
      if (control_a != control_b) begin
        if (mismatches < 4) begin
          $display("traces differ:");
          if (control_a.stage_wr_ready != control_b.stage_wr_ready)
            $display(
                "  %0t stage_wr_ready: %h / %h",
                $time,
                control_a.stage_wr_ready,
                control_b.stage_wr_ready
            );
          if (control_a.stage_rd_ready != control_b.stage_rd_ready)
            $display(
                "  %0t stage_rd_ready: %h / %h",
                $time,
                control_a.stage_rd_ready,
                control_b.stage_rd_ready
            );
          if (control_a.stage_rd_data_valid != control_b.stage_rd_data_valid)
            $display(
                "  %0t stage_rd_data_valid: %h / %h",
                $time,
                control_a.stage_rd_data_valid,
                control_b.stage_rd_data_valid
            );
          if (control_a.bank_free != control_b.bank_free)
            $display("  %0t bank_free: %h / %h", $time, control_a.bank_free, control_b.bank_free);
          if (control_a.dispatch_ready != control_b.dispatch_ready)
            $display(
                "  %0t dispatch_ready: %h / %h",
                $time,
                control_a.dispatch_ready,
                control_b.dispatch_ready
            );
          if (control_a.kill_ready != control_b.kill_ready)
            $display(
                "  %0t kill_ready: %h / %h", $time, control_a.kill_ready, control_b.kill_ready
            );
          if (control_a.release_ready != control_b.release_ready)
            $display(
                "  %0t release_ready: %h / %h",
                $time,
                control_a.release_ready,
                control_b.release_ready
            );
          if (control_a.core_busy != control_b.core_busy)
            $display("  %0t core_busy: %h / %h", $time, control_a.core_busy, control_b.core_busy);
          if (control_a.done_valid != control_b.done_valid)
            $display(
                "  %0t done_valid: %h / %h", $time, control_a.done_valid, control_b.done_valid
            );
          if (control_a.done != control_b.done)
            $display("  %0t done: %h / %h", $time, control_a.done, control_b.done);
          if (control_a.key_req_valid != control_b.key_req_valid)
            $display(
                "  %0t key_req_valid: %h / %h",
                $time,
                control_a.key_req_valid,
                control_b.key_req_valid
            );
          if (control_a.key_op != control_b.key_op)
            $display("  %0t key_op: %h / %h", $time, control_a.key_op, control_b.key_op);
          if (control_a.key_slot != control_b.key_slot)
            $display("  %0t key_slot: %h / %h", $time, control_a.key_slot, control_b.key_slot);
          if (control_a.key_word != control_b.key_word)
            $display("  %0t key_word: %h / %h", $time, control_a.key_word, control_b.key_word);
          if (control_a.key_context != control_b.key_context)
            $display(
                "  %0t key_context: %h / %h", $time, control_a.key_context, control_b.key_context
            );
          if (control_a.key_curve != control_b.key_curve)
            $display("  %0t key_curve: %h / %h", $time, control_a.key_curve, control_b.key_curve);
          if (control_a.key_usage != control_b.key_usage)
            $display("  %0t key_usage: %h / %h", $time, control_a.key_usage, control_b.key_usage);
          if (control_a.key_generation != control_b.key_generation)
            $display(
                "  %0t key_generation: %h / %h",
                $time,
                control_a.key_generation,
                control_b.key_generation
            );
          if (control_a.rng_ready != control_b.rng_ready)
            $display("  %0t rng_ready: %h / %h", $time, control_a.rng_ready, control_b.rng_ready);
          if (control_a.ram_enable != control_b.ram_enable)
            $display(
                "  %0t ram_enable: %h / %h", $time, control_a.ram_enable, control_b.ram_enable
            );
          if (control_a.ram_write != control_b.ram_write)
            $display("  %0t ram_write: %h / %h", $time, control_a.ram_write, control_b.ram_write);
          if (control_a.ram_addr != control_b.ram_addr)
            $display("  %0t ram_addr: %h / %h", $time, control_a.ram_addr, control_b.ram_addr);
          if (control_a.rom_curve != control_b.rom_curve)
            $display("  %0t rom_curve: %h / %h", $time, control_a.rom_curve, control_b.rom_curve);
          if (control_a.rom_item != control_b.rom_item)
            $display("  %0t rom_item: %h / %h", $time, control_a.rom_item, control_b.rom_item);
          if (control_a.rom_word != control_b.rom_word)
            $display("  %0t rom_word: %h / %h", $time, control_a.rom_word, control_b.rom_word);
          if (control_a.cfg_valid != control_b.cfg_valid)
            $display("  %0t cfg_valid: %h / %h", $time, control_a.cfg_valid, control_b.cfg_valid);
          if (control_a.cfg_sel != control_b.cfg_sel)
            $display("  %0t cfg_sel: %h / %h", $time, control_a.cfg_sel, control_b.cfg_sel);
          if (control_a.cfg_index != control_b.cfg_index)
            $display("  %0t cfg_index: %h / %h", $time, control_a.cfg_index, control_b.cfg_index);
          if (control_a.call_valid != control_b.call_valid)
            $display(
                "  %0t call_valid: %h / %h", $time, control_a.call_valid, control_b.call_valid
            );
          if (control_a.call != control_b.call)
            $display("  %0t call: %h / %h", $time, control_a.call, control_b.call);
          if (control_a.seq_abort != control_b.seq_abort)
            $display("  %0t seq_abort: %h / %h", $time, control_a.seq_abort, control_b.seq_abort);
          if (control_a.job_secret != control_b.job_secret)
            $display(
                "  %0t job_secret: %h / %h", $time, control_a.job_secret, control_b.job_secret
            );
          if (control_a.host_rd_valid != control_b.host_rd_valid)
            $display(
                "  %0t host_rd_valid: %h / %h",
                $time,
                control_a.host_rd_valid,
                control_b.host_rd_valid
            );
          if (control_a.host_rd != control_b.host_rd)
            $display("  %0t host_rd: %h / %h", $time, control_a.host_rd, control_b.host_rd);
          if (control_a.host_wr_valid != control_b.host_wr_valid)
            $display(
                "  %0t host_wr_valid: %h / %h",
                $time,
                control_a.host_wr_valid,
                control_b.host_wr_valid
            );
          if (control_a.host_wr_addr != control_b.host_wr_addr)
            $display(
                "  %0t host_wr_addr: %h / %h", $time, control_a.host_wr_addr, control_b.host_wr_addr
            );
          if (control_a.host_wr_chunk != control_b.host_wr_chunk)
            $display(
                "  %0t host_wr_chunk: %h / %h",
                $time,
                control_a.host_wr_chunk,
                control_b.host_wr_chunk
            );
          if (control_a.host_wr_enable != control_b.host_wr_enable)
            $display(
                "  %0t host_wr_enable: %h / %h",
                $time,
                control_a.host_wr_enable,
                control_b.host_wr_enable
            );
          if (control_a.chk_clear != control_b.chk_clear)
            $display("  %0t chk_clear: %h / %h", $time, control_a.chk_clear, control_b.chk_clear);
          if (control_a.check_valid != control_b.check_valid)
            $display(
                "  %0t check_valid: %h / %h", $time, control_a.check_valid, control_b.check_valid
            );
          if (control_a.check != control_b.check)
            $display("  %0t check: %h / %h", $time, control_a.check, control_b.check);
          if (control_a.check_close != control_b.check_close)
            $display(
                "  %0t check_close: %h / %h", $time, control_a.check_close, control_b.check_close
            );
          if (control_a.fail_valid != control_b.fail_valid)
            $display(
                "  %0t fail_valid: %h / %h", $time, control_a.fail_valid, control_b.fail_valid
            );
          if (control_a.fail_status != control_b.fail_status)
            $display(
                "  %0t fail_status: %h / %h", $time, control_a.fail_status, control_b.fail_status
            );
          if (control_a.proto_parity_error != control_b.proto_parity_error)
            $display(
                "  %0t proto_parity_error: %h / %h",
                $time,
                control_a.proto_parity_error,
                control_b.proto_parity_error
            );
          if (control_a.zeroize != control_b.zeroize)
            $display("  %0t zeroize: %h / %h", $time, control_a.zeroize, control_b.zeroize);
          if (control_a.mul_zeroize != control_b.mul_zeroize)
            $display(
                "  %0t mul_zeroize: %h / %h", $time, control_a.mul_zeroize, control_b.mul_zeroize
            );
          if (control_a.load_valid != control_b.load_valid)
            $display(
                "  %0t load_valid: %h / %h", $time, control_a.load_valid, control_b.load_valid
            );
          if (control_a.load_public != control_b.load_public)
            $display(
                "  %0t load_public: %h / %h", $time, control_a.load_public, control_b.load_public
            );
          if (control_a.load_bank != control_b.load_bank)
            $display("  %0t load_bank: %h / %h", $time, control_a.load_bank, control_b.load_bank);
          if (control_a.load_cofactor != control_b.load_cofactor)
            $display(
                "  %0t load_cofactor: %h / %h",
                $time,
                control_a.load_cofactor,
                control_b.load_cofactor
            );
          if (control_a.load_chunk != control_b.load_chunk)
            $display(
                "  %0t load_chunk: %h / %h", $time, control_a.load_chunk, control_b.load_chunk
            );
          if (control_a.blind_start != control_b.blind_start)
            $display(
                "  %0t blind_start: %h / %h", $time, control_a.blind_start, control_b.blind_start
            );
          if (control_a.pc != control_b.pc)
            $display("  %0t pc: %h / %h", $time, control_a.pc, control_b.pc);
          if (control_a.running != control_b.running)
            $display("  %0t running: %h / %h", $time, control_a.running, control_b.running);
          if (control_a.call_mode != control_b.call_mode)
            $display("  %0t call_mode: %h / %h", $time, control_a.call_mode, control_b.call_mode);
          if (control_a.counters != control_b.counters)
            $display("  %0t counters: %h / %h", $time, control_a.counters, control_b.counters);
          if (control_a.stack_ptr != control_b.stack_ptr)
            $display("  %0t stack_ptr: %h / %h", $time, control_a.stack_ptr, control_b.stack_ptr);
          if (control_a.scoreboard != control_b.scoreboard)
            $display(
                "  %0t scoreboard: %h / %h", $time, control_a.scoreboard, control_b.scoreboard
            );
          if (control_a.call_ready != control_b.call_ready)
            $display(
                "  %0t call_ready: %h / %h", $time, control_a.call_ready, control_b.call_ready
            );
          if (control_a.busy != control_b.busy)
            $display("  %0t busy: %h / %h", $time, control_a.busy, control_b.busy);
          if (control_a.done_call != control_b.done_call)
            $display("  %0t done_call: %h / %h", $time, control_a.done_call, control_b.done_call);
          if (control_a.fault != control_b.fault)
            $display("  %0t fault: %h / %h", $time, control_a.fault, control_b.fault);
          if (control_a.scalar_req != control_b.scalar_req)
            $display(
                "  %0t scalar_req: %h / %h", $time, control_a.scalar_req, control_b.scalar_req
            );
          if (control_a.curve_mode != control_b.curve_mode)
            $display(
                "  %0t curve_mode: %h / %h", $time, control_a.curve_mode, control_b.curve_mode
            );
          if (control_a.rd0_valid != control_b.rd0_valid)
            $display("  %0t rd0_valid: %h / %h", $time, control_a.rd0_valid, control_b.rd0_valid);
          if (control_a.rd0 != control_b.rd0)
            $display("  %0t rd0: %h / %h", $time, control_a.rd0, control_b.rd0);
          if (control_a.rd1_valid != control_b.rd1_valid)
            $display("  %0t rd1_valid: %h / %h", $time, control_a.rd1_valid, control_b.rd1_valid);
          if (control_a.rd1 != control_b.rd1)
            $display("  %0t rd1: %h / %h", $time, control_a.rd1, control_b.rd1);
          if (control_a.wr0_valid != control_b.wr0_valid)
            $display("  %0t wr0_valid: %h / %h", $time, control_a.wr0_valid, control_b.wr0_valid);
          if (control_a.wr0_addr != control_b.wr0_addr)
            $display("  %0t wr0_addr: %h / %h", $time, control_a.wr0_addr, control_b.wr0_addr);
          if (control_a.wr0_chunk != control_b.wr0_chunk)
            $display("  %0t wr0_chunk: %h / %h", $time, control_a.wr0_chunk, control_b.wr0_chunk);
          if (control_a.wr0_enable != control_b.wr0_enable)
            $display(
                "  %0t wr0_enable: %h / %h", $time, control_a.wr0_enable, control_b.wr0_enable
            );
          if (control_a.wr1_valid != control_b.wr1_valid)
            $display("  %0t wr1_valid: %h / %h", $time, control_a.wr1_valid, control_b.wr1_valid);
          if (control_a.wr1_addr != control_b.wr1_addr)
            $display("  %0t wr1_addr: %h / %h", $time, control_a.wr1_addr, control_b.wr1_addr);
          if (control_a.wr1_chunk != control_b.wr1_chunk)
            $display("  %0t wr1_chunk: %h / %h", $time, control_a.wr1_chunk, control_b.wr1_chunk);
          if (control_a.wr1_enable != control_b.wr1_enable)
            $display(
                "  %0t wr1_enable: %h / %h", $time, control_a.wr1_enable, control_b.wr1_enable
            );
          if (control_a.mul_cfg_busy != control_b.mul_cfg_busy)
            $display(
                "  %0t mul_cfg_busy: %h / %h", $time, control_a.mul_cfg_busy, control_b.mul_cfg_busy
            );
          if (control_a.mul_req_valid != control_b.mul_req_valid)
            $display(
                "  %0t mul_req_valid: %h / %h",
                $time,
                control_a.mul_req_valid,
                control_b.mul_req_valid
            );
          if (control_a.mul_req_ready != control_b.mul_req_ready)
            $display(
                "  %0t mul_req_ready: %h / %h",
                $time,
                control_a.mul_req_ready,
                control_b.mul_req_ready
            );
          if (control_a.mul_lead != control_b.mul_lead)
            $display("  %0t mul_lead: %h / %h", $time, control_a.mul_lead, control_b.mul_lead);
          if (control_a.mul_mod_sel != control_b.mul_mod_sel)
            $display(
                "  %0t mul_mod_sel: %h / %h", $time, control_a.mul_mod_sel, control_b.mul_mod_sel
            );
          if (control_a.mul_plain != control_b.mul_plain)
            $display("  %0t mul_plain: %h / %h", $time, control_a.mul_plain, control_b.mul_plain);
          if (control_a.mul_dst != control_b.mul_dst)
            $display("  %0t mul_dst: %h / %h", $time, control_a.mul_dst, control_b.mul_dst);
          if (control_a.mul_chunk != control_b.mul_chunk)
            $display("  %0t mul_chunk: %h / %h", $time, control_a.mul_chunk, control_b.mul_chunk);
          if (control_a.mul_last != control_b.mul_last)
            $display("  %0t mul_last: %h / %h", $time, control_a.mul_last, control_b.mul_last);
          if (control_a.mul_rsp_valid != control_b.mul_rsp_valid)
            $display(
                "  %0t mul_rsp_valid: %h / %h",
                $time,
                control_a.mul_rsp_valid,
                control_b.mul_rsp_valid
            );
          if (control_a.mul_rsp_dst != control_b.mul_rsp_dst)
            $display(
                "  %0t mul_rsp_dst: %h / %h", $time, control_a.mul_rsp_dst, control_b.mul_rsp_dst
            );
          if (control_a.mul_rsp_chunk != control_b.mul_rsp_chunk)
            $display(
                "  %0t mul_rsp_chunk: %h / %h",
                $time,
                control_a.mul_rsp_chunk,
                control_b.mul_rsp_chunk
            );
          if (control_a.mul_rsp_last != control_b.mul_rsp_last)
            $display(
                "  %0t mul_rsp_last: %h / %h", $time, control_a.mul_rsp_last, control_b.mul_rsp_last
            );
          if (control_a.mul_secret != control_b.mul_secret)
            $display(
                "  %0t mul_secret: %h / %h", $time, control_a.mul_secret, control_b.mul_secret
            );
          if (control_a.row_issue != control_b.row_issue)
            $display("  %0t row_issue: %h / %h", $time, control_a.row_issue, control_b.row_issue);
          if (control_a.row_dummy != control_b.row_dummy)
            $display("  %0t row_dummy: %h / %h", $time, control_a.row_dummy, control_b.row_dummy);
          if (control_a.alu_cfg_busy != control_b.alu_cfg_busy)
            $display(
                "  %0t alu_cfg_busy: %h / %h", $time, control_a.alu_cfg_busy, control_b.alu_cfg_busy
            );
          if (control_a.alu_req_valid != control_b.alu_req_valid)
            $display(
                "  %0t alu_req_valid: %h / %h",
                $time,
                control_a.alu_req_valid,
                control_b.alu_req_valid
            );
          if (control_a.alu_req_ready != control_b.alu_req_ready)
            $display(
                "  %0t alu_req_ready: %h / %h",
                $time,
                control_a.alu_req_ready,
                control_b.alu_req_ready
            );
          if (control_a.alu_op != control_b.alu_op)
            $display("  %0t alu_op: %h / %h", $time, control_a.alu_op, control_b.alu_op);
          if (control_a.alu_mod_sel != control_b.alu_mod_sel)
            $display(
                "  %0t alu_mod_sel: %h / %h", $time, control_a.alu_mod_sel, control_b.alu_mod_sel
            );
          if (control_a.alu_dst != control_b.alu_dst)
            $display("  %0t alu_dst: %h / %h", $time, control_a.alu_dst, control_b.alu_dst);
          if (control_a.alu_dst2 != control_b.alu_dst2)
            $display("  %0t alu_dst2: %h / %h", $time, control_a.alu_dst2, control_b.alu_dst2);
          if (control_a.alu_chunk != control_b.alu_chunk)
            $display("  %0t alu_chunk: %h / %h", $time, control_a.alu_chunk, control_b.alu_chunk);
          if (control_a.alu_last != control_b.alu_last)
            $display("  %0t alu_last: %h / %h", $time, control_a.alu_last, control_b.alu_last);
          if (control_a.alu_rsp_valid != control_b.alu_rsp_valid)
            $display(
                "  %0t alu_rsp_valid: %h / %h",
                $time,
                control_a.alu_rsp_valid,
                control_b.alu_rsp_valid
            );
          if (control_a.alu_rsp_dst != control_b.alu_rsp_dst)
            $display(
                "  %0t alu_rsp_dst: %h / %h", $time, control_a.alu_rsp_dst, control_b.alu_rsp_dst
            );
          if (control_a.alu_rsp_chunk != control_b.alu_rsp_chunk)
            $display(
                "  %0t alu_rsp_chunk: %h / %h",
                $time,
                control_a.alu_rsp_chunk,
                control_b.alu_rsp_chunk
            );
          if (control_a.alu_rsp_last != control_b.alu_rsp_last)
            $display(
                "  %0t alu_rsp_last: %h / %h", $time, control_a.alu_rsp_last, control_b.alu_rsp_last
            );
          if (control_a.flags_valid != control_b.flags_valid)
            $display(
                "  %0t flags_valid: %h / %h", $time, control_a.flags_valid, control_b.flags_valid
            );
          if (control_a.rand_ready != control_b.rand_ready)
            $display(
                "  %0t rand_ready: %h / %h", $time, control_a.rand_ready, control_b.rand_ready
            );
          if (control_a.blind_busy != control_b.blind_busy)
            $display(
                "  %0t blind_busy: %h / %h", $time, control_a.blind_busy, control_b.blind_busy
            );
          if (control_a.slots != control_b.slots)
            $display("  %0t slots: %h / %h", $time, control_a.slots, control_b.slots);
          if (control_a.scalar_parity_error != control_b.scalar_parity_error)
            $display(
                "  %0t scalar_parity_error: %h / %h",
                $time,
                control_a.scalar_parity_error,
                control_b.scalar_parity_error
            );
        end
        mismatches++;
      end
      if (control_a.row_issue) rows++;
      cycles++;
    end
  end

  // One staged word, the same in both copies or one of its own in each
  task automatic stage_word(input logic bank, input int address, input word_t data_a,
                            input word_t data_b);
    @(negedge clk);
    stage_wr_valid = 1'b1;
    stage_wr_bank  = bank;
    stage_wr_addr  = stage_addr_t'(address);
    stage_data[0]  = data_a;
    stage_data[1]  = data_b;
    #1;
    while (!control_a.stage_wr_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    stage_wr_valid = 1'b0;
  endtask

  // Job word, size word and the curve table of a loaded prime or Edwards curve
  task automatic stage_job(input logic bank, input job_op_e op, input logic [3:0] field);
    stage_job_word_t job_word;
    stage_size_word_t size_word;
    int address;
    job_word = '0;
    job_word.op = op;
    job_word.curve = CurveLoaded;
    job_word.digest_bits = (op == OpEcdsaSign) ? 16'(DigestBits) : '0;
    size_word = '0;
    size_word.words_p = word_count_t'(Words);
    size_word.words_n = word_count_t'(Words);
    size_word.digest_words = (op == OpEcdsaSign) ? word_count_t'(DigestBits / 64) : '0;
    stage_word(bank, int'(StageJobAddr), word_t'(job_word), word_t'(job_word));
    stage_word(bank, int'(StageSizeAddr), word_t'(size_word), word_t'(size_word));
    stage_word(bank, int'(StageCurveAddr), word_t'({Words[3:0], Words[3:0], 4'h0, field}), word_t'({
               Words[3:0], Words[3:0], 4'h0, field}));
    address = int'(StageCurveAddr) + 1;
    for (int sel = 0; sel < 6; sel++) begin
      for (int i = 0; i < Words; i++) begin
        stage_word(bank, address, word_t'(kt_value_word(sel, i)), word_t'(kt_value_word(sel, i)));
        address++;
      end
    end
    stage_word(bank, address, word_t'(kt_value_word(6, 0)), word_t'(kt_value_word(6, 0)));
  endtask

  // Public operand words from address on
  task automatic stage_public(input logic bank, inout int address, input int sel);
    for (int i = 0; i < Words; i++) begin
      stage_word(bank, address, word_t'(kt_value_word(sel, i)), word_t'(kt_value_word(sel, i)));
      address++;
    end
  endtask

  // A scalar of its own in each copy
  task automatic stage_scalar(input logic bank, input int address);
    word_t scalar[2][Words];
    for (int c = 0; c < 2; c++) begin
      kt_new_scalar(c);
      for (int i = 0; i < Words; i++) scalar[c][i] = word_t'(kt_scalar_word(c, i));
    end
    for (int i = 0; i < Words; i++) stage_word(bank, address + i, scalar[0][i], scalar[1][i]);
  endtask

  // Result words of both copies, read from the bank before its release, into the checker
  task automatic read_result(input logic bank);
    for (int i = 0; i < 2 * Words; i++) begin
      @(negedge clk);
      stage_rd_valid = 1'b1;
      stage_rd.bank  = bank;
      stage_rd.addr  = StageResultAddr + stage_addr_t'(i);
      #1;
      while (!control_a.stage_rd_ready) begin
        @(negedge clk);
        #1;
      end
      @(negedge clk);
      stage_rd_valid = 1'b0;
      #1;
      if (!control_a.stage_rd_data_valid) $fatal(1, "no staging read data");
      kt_result_word(0, i, longint'(u_miter.g_copy[0].u_core.stage_rd_data.data));
      kt_result_word(1, i, longint'(u_miter.g_copy[1].u_core.stage_rd_data.data));
    end
  endtask

  // One secret job from staging to release. It passes when it ends with OK, issued multiplier
  // rows, the traces never differed, and each copy's result is that of its own scalar.
  task automatic run_job(input string curve_name, input job_op_e op, input logic bank,
                         input logic [3:0] field);
    int address;
    int waited;
    int start_mismatches;
    int start_rows;
    int checked[2];
    status_e status;
    start_mismatches = mismatches;
    start_rows = rows;
    stage_job(bank, op, field);
    address = int'(StageOperandAddr);
    unique case (op)
      OpPointMul, OpEcdh: begin
        stage_public(bank, address, 7);
        stage_public(bank, address, 8);
        stage_scalar(bank, address);
      end
      OpKeyLoad: stage_scalar(bank, address);
      OpEcdsaSign: begin
        for (int i = 0; i < DigestBits / 64; i++) begin
          word_t digest;
          digest = word_t'(kt_digest_word(i));
          stage_word(bank, address, digest, digest);
          address++;
        end
        stage_scalar(bank, address);
      end
      default:   ;
    endcase

    @(negedge clk);
    dispatch_valid = 1'b1;
    dispatch.bank  = bank;
    #1;
    while (!control_a.dispatch_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    dispatch_valid = 1'b0;

    waited = 0;
    while (!control_a.done_valid && waited < JobTimeout) begin
      @(negedge clk);
      waited++;
    end
    status = control_a.done.status;
    done_ready = 1'b1;
    @(negedge clk);
    done_ready = 1'b0;
    checked = '{0, 0};
    if (waited < JobTimeout && status == StatusOk) begin
      read_result(bank);
      for (int c = 0; c < 2; c++) checked[c] = kt_check(int'(op), c);
    end
    @(negedge clk);
    release_valid = 1'b1;
    release_bank  = bank;
    @(negedge clk);
    release_valid = 1'b0;

    if (waited < JobTimeout && status == StatusOk && rows > start_rows
        && mismatches == start_mismatches && checked[0] == 1 && checked[1] == 1) begin
      passed++;
      $display("%s %s: OK after %0d cycles, %0d rows", curve_name, op.name(), waited,
               rows - start_rows);
    end else begin
      failed++;
      $display(
          "%s %s: status %s after %0d cycles, %0d rows, %0d cycles with differing traces, results %0d and %0d",
          curve_name, op.name(), status.name(), waited, rows - start_rows,
          mismatches - start_mismatches, checked[0], checked[1]);
    end
  endtask

  initial begin
    string curves[2];
    job_op_e ops[5];
    job_op_e edwards_ops[4];
    int job;
    passed = 0;
    failed = 0;
    mismatches = 0;
    rows = 0;
    cycles = 0;
    stage_wr_valid = 1'b0;
    stage_wr_bank = 1'b0;
    stage_wr_addr = '0;
    stage_rd_valid = 1'b0;
    stage_rd = '0;
    stage_data = '{default: '0};
    dispatch_valid = 1'b0;
    dispatch = '0;
    done_ready = 1'b0;
    release_valid = 1'b0;
    release_bank = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Both banks are cleared after reset, and a released bank again before its next job
    curves = '{"secp128r1", "secp128r2"};
    ops = '{OpPointMul, OpEcdh, OpKeyGen, OpKeyLoad, OpEcdsaSign};
    job = 0;
    foreach (curves[c]) begin
      if (kt_curve(curves[c]) != Words) $fatal(1, "%s is not a two-word curve", curves[c]);
      foreach (ops[o]) begin
        while (!control_a.bank_free[job%2]) @(negedge clk);
        run_job(curves[c], ops[o], logic'(job % 2), HeaderPrime);
        job++;
      end
    end

    // A loaded Edwards table (FIELD 2) with a = 2, which takes the general formulas
    edwards_ops = '{OpPointMul, OpEcdh, OpKeyGen, OpKeyLoad};
    if (kt_edwards_curve(EdwardsBits) != Words) $fatal(1, "no two-word Edwards curve");
    foreach (edwards_ops[o]) begin
      while (!control_a.bank_free[job%2]) @(negedge clk);
      run_job("edwards128", edwards_ops[o], logic'(job % 2), HeaderEdwards);
      job++;
    end

    $finish;
  end

  // Verdict after the simulator's own finish message
  final begin
    $display("%0d passed, %0d failed", passed, failed);
  end

endmodule
