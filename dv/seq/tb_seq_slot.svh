// B-233 ladder slot length and multiplier occupancy, included into tb_seq under SEQ_SLOT

localparam int SlotCycles = 48;

// Slot monitor
longint ladder_cycle;
longint slot_start;
longint slot_first;
longint slot_last;
longint slot_longest;
longint slot_shortest;
int slot_count;
longint idle_row_cycles;
longint dummy_row_cycles;
longint loop_dummy_first;
longint loop_dummy_last;
logic slot_begin;
logic slot_end;

// Counter 0 holds the slot index, so a SETC on it opens the first slot and every
// LOOP on it closes one. The last LOOP falls through with the counter at zero. The
// opcodes are compared by name because their enum is local to ipk_seq.
assign slot_begin = dut.can_act && dut.is_ctrl && dut.ci.sel == 0
    && dut.ci.opcode.name() == "OpcSetc";
assign slot_end = dut.can_act && dut.is_ctrl && dut.ci.sel == 0
    && dut.ci.opcode.name() == "OpcLoop";

// Cycle log of one steady-state slot (the tenth), for the slot schedule in the documentation
localparam int LoggedSlot = 10;
bit slot_log = 1'b1;

always @(posedge clk) begin
  if (rst_n && busy && slot_log && slot_count == LoggedSlot) begin
    $display("slot cycle %2d: %-6s %-22s %-16s %s", ladder_cycle - slot_start,
             (dut.beat_go || (dut.can_act && dut.is_ctrl)) ? $sformatf("pc %0d", dut.pc_q - 1)
             : "", (mul_req_valid && mul_req_ready) ? $sformatf("product r%0d issued", mul_req.dst)
             : "", row_dummy ? "dummy row" : (!row_issue ? "no row" : $sformatf
             ("context %0d %s%s", u_mul.pick, u_mul.cand_chain[u_mul.pick] ? "fold" : "mult",
              u_mul.cand_lead[u_mul.pick] ? " lead" : "")),
             (mul_rsp_valid && mul_rsp.last) ? $sformatf("product r%0d written", mul_rsp.dst) : "");
  end
end

always @(posedge clk) begin
  if (call_valid && call_ready) begin
    ladder_cycle = 0;
    slot_count = 0;
    slot_first = -1;
    slot_last = -1;
    slot_longest = 0;
    slot_shortest = CaseTimeout;
    idle_row_cycles = 0;
    dummy_row_cycles = 0;
    loop_dummy_first = 0;
    loop_dummy_last = 0;
  end else if (rst_n && busy) begin
    if (!row_issue) idle_row_cycles++;
    if (row_dummy) dummy_row_cycles++;
    if (slot_begin) begin
      slot_start = ladder_cycle;
      slot_first = ladder_cycle;
      loop_dummy_first = dummy_row_cycles;
    end
    if (slot_end) begin
      if (ladder_cycle - slot_start > slot_longest) slot_longest = ladder_cycle - slot_start;
      if (ladder_cycle - slot_start < slot_shortest) slot_shortest = ladder_cycle - slot_start;
      slot_start = ladder_cycle;
      slot_last = ladder_cycle;
      loop_dummy_last = dummy_row_cycles;
      slot_count++;
    end
    ladder_cycle++;
  end
end

// One ladder call, its result checked against OpenSSL and its figures against the targets
task automatic measure_slots(input string kind);
  bit finished;
  int errors;
  int slots;
  int secret;
  int flags;
  set_curve("sect233r1");
  run_case(kind, finished);
  tb_call_params(secret, slots, flags);
  check(finished, $sformatf("%s on sect233r1 finished", kind));
  if (!finished) return;
  collect();
  errors = tb_check();
  check(errors == 0, $sformatf("%s on sect233r1 result equals OpenSSL", kind));
  check(secret == 1 && ladder_cycle == trace_cycles, $sformatf(
        "%s ran in secret mode for %0d monitored cycles", kind, ladder_cycle));
  check(slot_count == slots && slot_first >= 0, $sformatf(
        "%s closed %0d slots of %0d", kind, slot_count, slots));

  $display("%s on sect233r1: %0d cycles for %0d slots, %0.2f cycles a slot", kind, trace_cycles,
           slots, real'(trace_cycles) / real'(slots));
  $display("%s loop: %0d cycles, slots of %0d to %0d cycles, %0d before and %0d after it", kind,
           slot_last - slot_first, slot_shortest, slot_longest, slot_first,
           trace_cycles - slot_last);
  $display("%s rows: %0d cycles without a row, %0d dummy rows (%0d in the loop), %0d real rows",
           kind, idle_row_cycles, dummy_row_cycles, loop_dummy_last - loop_dummy_first,
           trace_cycles - idle_row_cycles - dummy_row_cycles);

  check(trace_cycles <= longint'(SlotCycles) * slots, $sformatf(
        "%s routine within %0d cycles a slot (%0d cycles, limit %0d)",
        kind,
        SlotCycles,
        trace_cycles,
        SlotCycles * slots
        ));
  check(slot_longest <= longint'(SlotCycles), $sformatf(
        "%s longest slot within %0d cycles (%0d)", kind, SlotCycles, slot_longest));
  check(idle_row_cycles == 0, $sformatf(
        "%s multiplier issues a row in every cycle (%0d cycles without)", kind, idle_row_cycles));
endtask
