// Microcoded sequencer of one core.
// We fetch from the microcode ROM into an issue register, check the scoreboard there, and
// issue a unit instruction one chunk a cycle to the operand stage (ipk_seq_operand), which
// reads the register file and freezes the whole pipe while its unit is not ready. Control
// state carries parity, and any mismatch stops issue and raises fault_o until ipk_proto aborts
// the call. A zero flag per register lets public calls branch on a value.
module ipk_seq
  import ipk_pkg::*;
  import ipk_seq_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type call_t = ipk_pkg::seq_call_t,
    parameter type scalar_req_t = ipk_pkg::scalar_req_t,
    parameter type scalar_rsp_t = ipk_pkg::scalar_rsp_t,
    parameter type rf_rd_req_t = ipk_pkg::rf_rd_req_t,
    parameter type rf_wr_t = ipk_pkg::rf_wr_t,
    parameter type mul_req_t = ipk_pkg::mul_req_t,
    parameter type mul_rsp_t = ipk_pkg::mul_rsp_t,
    parameter type alu_req_t = ipk_pkg::alu_req_t,
    parameter type alu_rsp_t = ipk_pkg::alu_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Calls from ipk_proto
    input  logic        call_valid_i,
    output logic        call_ready_o,
    input  call_t       call_i,
    input  curve_mode_t curve_mode_i,
    input  logic        job_secret_i,
    input  logic        abort_i,
    output logic        busy_o,
    output logic        done_o,
    output logic        fault_o,

    // Scalar register in ipk_proto
    output scalar_req_t scalar_req_o,
    input  scalar_rsp_t scalar_rsp_i,

    // Register file access by ipk_proto while idle
    input  logic       host_rd_valid_i,
    input  rf_rd_req_t host_rd_i,
    output chunk_t     host_rd_data_o,
    input  logic       host_wr_valid_i,
    input  rf_wr_t     host_wr_i,

    // Register file
    output logic       rf_rd0_valid_o,
    output rf_rd_req_t rf_rd0_o,
    input  chunk_t     rf_rd0_data_i,
    output logic       rf_rd1_valid_o,
    output rf_rd_req_t rf_rd1_o,
    input  chunk_t     rf_rd1_data_i,
    output logic       rf_wr0_valid_o,
    output rf_wr_t     rf_wr0_o,
    output logic       rf_wr1_valid_o,
    output rf_wr_t     rf_wr1_o,

    // Multiplier
    output logic     mul_req_valid_o,
    input  logic     mul_req_ready_i,
    output mul_req_t mul_req_o,
    input  logic     mul_rsp_valid_i,
    input  mul_rsp_t mul_rsp_i,
    output logic     mul_secret_o,

    // ALU
    output logic     alu_req_valid_o,
    input  logic     alu_req_ready_i,
    output alu_req_t alu_req_o,
    input  logic     alu_rsp_valid_i,
    input  alu_rsp_t alu_rsp_i
);

  localparam int unsigned Registers = Cfg.rf_entries;
  localparam int unsigned Counters = 4;
  localparam int unsigned StackDepth = 4;
  localparam int unsigned StackPtrBits = $clog2(StackDepth + 1);

  typedef enum logic {
    StateIdle = 1'b0,
    StateRun  = 1'b1
  } state_e;

  // Call state, covered by one parity bit
  typedef struct packed {
    state_e                  state;
    logic                    secret;
    loop_count_t             bound;
    logic [CallFlagBits-1:0] flags;
    scalar_mode_e            mode;
    chunk_index_t            chunks_p;
    chunk_index_t            chunks_n;
    logic                    binary;
  } call_state_t;

  // Registers
  call_state_t call_q, call_d;
  logic call_parity_q;
  ucode_addr_t pc_q, pc_d;
  logic pc_parity_q;
  loop_count_t counter_q[Counters];
  loop_count_t counter_d[Counters];
  logic [Counters-1:0] counter_parity_q;
  ucode_addr_t stack_q[StackDepth];
  ucode_addr_t stack_d[StackDepth];
  logic [StackDepth-1:0] stack_parity_q;
  logic [StackPtrBits-1:0] stack_ptr_q, stack_ptr_d;
  logic stack_ptr_parity_q;

  logic ir_valid_q, ir_valid_d;
  instr_t ir_q, ir_d;
  chunk_index_t beat_q, beat_d;
  logic scalar_settling_q, scalar_settling_d;
  logic [Registers-1:0] busy_q, busy_d;
  logic [Registers-1:0] zero;
  logic zero_parity_error;
  logic fault_q;
  logic done_q;

  // ROM
  instr_t rom_data;
  ucode_addr_t entry_addr;
  logic entry_valid;

  ipk_ucode_rom u_rom (
      .addr_i       (pc_q),
      .data_o       (rom_data),
      .routine_i    (call_i.routine),
      .entry_o      (entry_addr),
      .entry_valid_o(entry_valid)
  );

  // Decode
  unit_instr_t ui;
  ctrl_instr_t ci;
  logic is_unit;
  logic is_ctrl;
  logic uses_a;
  logic uses_b;
  logic has_dst;
  logic has_dst2;
  logic to_mul;
  logic illegal;
  logic square_on_mul;
  chunk_index_t last_chunk;
  rf_addr_t b_eff;
  logic uses_public;
  logic value_branch;
  rf_addr_t branch_reg;

  assign ui = unit_instr_t'(ir_q);
  assign ci = ctrl_instr_t'(ir_q);

  always_comb begin
    is_unit  = 1'b0;
    is_ctrl  = 1'b0;
    uses_a   = 1'b0;
    uses_b   = 1'b0;
    has_dst  = 1'b0;
    has_dst2 = 1'b0;
    to_mul   = 1'b0;
    illegal  = 1'b0;
    unique case (ui.opcode)
      OpcMul: begin
        is_unit = 1'b1;
        to_mul  = 1'b1;
        uses_a  = 1'b1;
        uses_b  = 1'b1;
        has_dst = 1'b1;
      end
      OpcAdd, OpcSub, OpcXor, OpcSel: begin
        is_unit = 1'b1;
        uses_a  = 1'b1;
        uses_b  = 1'b1;
        has_dst = 1'b1;
      end
      OpcSqr: begin
        is_unit = 1'b1;
        to_mul  = square_on_mul;
        uses_a  = 1'b1;
        uses_b  = square_on_mul;
        has_dst = 1'b1;
      end
      OpcDbl, OpcMov: begin
        is_unit = 1'b1;
        uses_a  = 1'b1;
        has_dst = 1'b1;
      end
      OpcSwap: begin
        is_unit  = 1'b1;
        uses_a   = 1'b1;
        uses_b   = 1'b1;
        has_dst  = 1'b1;
        has_dst2 = 1'b1;
      end
      OpcCmp: begin
        is_unit = 1'b1;
        uses_a  = 1'b1;
        uses_b  = 1'b1;
      end
      OpcLdi: begin
        is_unit = 1'b1;
        has_dst = 1'b1;
      end
      OpcNop, OpcJmp, OpcCall, OpcRet, OpcLoop, OpcSetc, OpcScal, OpcSync, OpcEnd: begin
        is_ctrl = 1'b1;
      end
      default: begin
        illegal = 1'b1;
      end
    endcase
  end

  // The ALU squarer folds fast-path polynomials only, so a carry-less Montgomery curve
  // squares on the multiplier as a product of the operand with itself
  assign square_on_mul = (curve_mode_i.field_mode == FieldBinaryMont);
  assign last_chunk = (ui.mod_sel == ModOrder) ? call_q.chunks_n : call_q.chunks_p;
  assign b_eff = (ui.opcode == OpcSqr) ? ui.a :
      ui.window ? ui.b + rf_addr_t'(scalar_rsp_i.public_bits) : ui.b;
  assign uses_public = (is_unit && ui.opcode == OpcMul && ui.window)
                     || (is_ctrl && ci.opcode == OpcJmp && ci.cond == CondPair);
  assign value_branch = is_ctrl && ci.opcode == OpcJmp
                      && (ci.cond == CondRzero || ci.cond == CondRnonzero);
  assign branch_reg = rf_addr_t'(ci.imm);

  // Parity checks
  logic [Counters-1:0] counter_bad;
  logic [StackDepth-1:0] stack_bad;
  logic parity_bad;
  logic rom_bad;
  logic misuse;
  logic stack_overflow;
  logic stack_underflow;
  logic fault_now;
  logic halted;

  for (genvar i = 0; i < Counters; i++) begin : g_counter_check
    assign counter_bad[i] = ^{counter_q[i], counter_parity_q[i]};
  end
  for (genvar i = 0; i < StackDepth; i++) begin : g_stack_check
    assign stack_bad[i] = ^{stack_q[i], stack_parity_q[i]};
  end

  assign parity_bad = (^{call_q, call_parity_q}) || (^{pc_q, pc_parity_q})
                    || (^{stack_ptr_q, stack_ptr_parity_q}) || (|counter_bad) || (|stack_bad)
                    || zero_parity_error;
  assign rom_bad = ir_valid_q && (^ir_q);
  assign misuse = ir_valid_q && (illegal || (is_unit && ui.reserved != '0)
                || (is_unit && ui.lead && !to_mul)
                || (is_ctrl && ci.reserved != '0)
                || (call_q.secret && uses_public && call_q.mode == PublicPair)
                || (call_q.secret && is_ctrl && ci.opcode == OpcJmp && ci.cond == CondPair)
                || (call_q.secret && value_branch));
  assign fault_now = parity_bad || rom_bad || misuse;
  assign halted = fault_q || fault_now;

  // Issue conditions
  logic freeze;
  logic stage_empty;
  logic hazard;
  logic settle_wait;
  logic drained;
  logic active;
  logic can_act;
  logic ctrl_go;
  logic beat_go;
  logic retire;
  logic redirect;
  ucode_addr_t redirect_pc;
  logic cond_true;
  logic finish;
  logic [StackPtrBits-2:0] stack_top;

  assign stack_top = stack_ptr_q[StackPtrBits-2:0] - 1'b1;

  assign active = (call_q.state != StateIdle);
  assign hazard = (uses_a && busy_q[ui.a]) || (uses_b && busy_q[b_eff])
                || (has_dst && busy_q[ui.dst]) || (has_dst2 && busy_q[ui.dst2]);
  assign settle_wait = uses_public && scalar_settling_q;
  assign drained = (busy_q == '0) && stage_empty;
  assign can_act = active && ir_valid_q && !halted && !freeze && !settle_wait;
  assign beat_go = can_act && is_unit && ((beat_q != '0) || !hazard);
  // A value branch waits until the register's last chunk is written
  assign ctrl_go = can_act && is_ctrl && !(value_branch && busy_q[branch_reg]);

  always_comb begin
    unique case (ci.cond)
      CondAlways:   cond_true = 1'b1;
      CondZero:     cond_true = (counter_q[ci.sel] == '0);
      CondNonzero:  cond_true = (counter_q[ci.sel] != '0);
      CondFlag:     cond_true = call_q.flags[ci.sel];
      CondNoflag:   cond_true = !call_q.flags[ci.sel];
      CondBinary:   cond_true = call_q.binary;
      CondPrime:    cond_true = !call_q.binary;
      CondPair:     cond_true = (scalar_rsp_i.public_bits[1:0] == ci.sel);
      CondRzero:    cond_true = zero[branch_reg];
      CondRnonzero: cond_true = !zero[branch_reg];
      default:      cond_true = 1'b0;
    endcase
  end

  // Pipeline and control state
  always_comb begin
    call_d = call_q;
    pc_d = pc_q;
    counter_d = counter_q;
    stack_d = stack_q;
    stack_ptr_d = stack_ptr_q;
    ir_valid_d = ir_valid_q;
    ir_d = ir_q;
    beat_d = beat_q;
    scalar_settling_d = 1'b0;
    busy_d = busy_q;
    retire = 1'b0;
    redirect = 1'b0;
    redirect_pc = ci.target;
    finish = 1'b0;
    stack_overflow = 1'b0;
    stack_underflow = 1'b0;

    // Result writes clear the scoreboard
    if (mul_rsp_valid_i && mul_rsp_i.last) begin
      busy_d[mul_rsp_i.dst] = 1'b0;
    end
    if (alu_rsp_valid_i && alu_rsp_i.last) begin
      busy_d[alu_rsp_i.dst] = 1'b0;
    end

    // Unit instruction beats
    if (beat_go) begin
      if (beat_q == '0) begin
        if (has_dst) begin
          busy_d[ui.dst] = 1'b1;
        end
        if (has_dst2) begin
          busy_d[ui.dst2] = 1'b1;
        end
      end
      if (beat_q == last_chunk) begin
        beat_d = '0;
        retire = 1'b1;
      end else begin
        beat_d = beat_q + 1'b1;
      end
    end

    // Control instructions
    if (ctrl_go) begin
      unique case (ci.opcode)
        OpcJmp: begin
          retire   = 1'b1;
          redirect = cond_true;
        end
        OpcCall: begin
          retire   = 1'b1;
          redirect = 1'b1;
          if (stack_ptr_q == StackPtrBits'(StackDepth)) begin
            stack_overflow = 1'b1;
          end else begin
            stack_d[stack_ptr_q[StackPtrBits-2:0]] = pc_q;
            stack_ptr_d = stack_ptr_q + 1'b1;
          end
        end
        OpcRet: begin
          retire   = 1'b1;
          redirect = 1'b1;
          if (stack_ptr_q == '0) begin
            stack_underflow = 1'b1;
          end else begin
            redirect_pc = stack_q[stack_top];
            stack_ptr_d = stack_ptr_q - 1'b1;
          end
        end
        OpcLoop: begin
          retire = 1'b1;
          if (counter_q[ci.sel] != '0) begin
            counter_d[ci.sel] = counter_q[ci.sel] - 1'b1;
            redirect = 1'b1;
          end
          scalar_settling_d = (ci.sel == 2'd0);
        end
        OpcSetc: begin
          retire = 1'b1;
          counter_d[ci.sel] = ci.imm + (ci.bound ? call_q.bound : '0);
          scalar_settling_d = (ci.sel == 2'd0);
        end
        OpcScal: begin
          retire = 1'b1;
          call_d.mode = scalar_mode_e'(ci.imm[2:0]);
          scalar_settling_d = 1'b1;
        end
        OpcSync: begin
          retire = drained;
        end
        OpcEnd: begin
          retire = drained;
          finish = drained;
        end
        default: begin
          retire = 1'b1;
        end
      endcase
    end

    // Fetch
    if (finish) begin
      call_d.state = StateIdle;
      ir_valid_d   = 1'b0;
    end else if (redirect) begin
      pc_d = redirect_pc;
      ir_valid_d = 1'b0;
    end else if (active && !halted && (!ir_valid_q || retire)) begin
      ir_d = rom_data;
      ir_valid_d = 1'b1;
      pc_d = pc_q + 1'b1;
    end

    // Call start
    if (call_valid_i && call_ready_o) begin
      call_d.state = StateRun;
      call_d.secret = call_i.secret;
      call_d.bound = call_i.bound;
      call_d.flags = call_i.flags;
      call_d.mode = ScalarBit;
      call_d.chunks_p = chunk_index_t'((curve_mode_i.words_p - 1'b1) >> 2);
      call_d.chunks_n = chunk_index_t'((curve_mode_i.words_n - 1'b1) >> 2);
      call_d.binary = (curve_mode_i.field_mode != FieldPrime);
      pc_d = entry_addr;
      ir_valid_d = 1'b0;
      beat_d = '0;
      stack_ptr_d = '0;
      for (int i = 0; i < Counters; i++) begin
        counter_d[i] = '0;
      end
      scalar_settling_d = 1'b1;
    end
  end

  // Control state with its parity
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      call_q <= '0;
      call_parity_q <= 1'b0;
      pc_q <= '0;
      pc_parity_q <= 1'b0;
      stack_ptr_q <= '0;
      stack_ptr_parity_q <= 1'b0;
      counter_parity_q <= '0;
      stack_parity_q <= '0;
      ir_valid_q <= 1'b0;
      ir_q <= '0;
      beat_q <= '0;
      scalar_settling_q <= 1'b0;
      busy_q <= '0;
      fault_q <= 1'b0;
      done_q <= 1'b0;
      for (int i = 0; i < Counters; i++) begin
        counter_q[i] <= '0;
      end
      for (int i = 0; i < StackDepth; i++) begin
        stack_q[i] <= '0;
      end
    end else if (abort_i) begin
      call_q <= '0;
      call_parity_q <= 1'b0;
      pc_q <= '0;
      pc_parity_q <= 1'b0;
      stack_ptr_q <= '0;
      stack_ptr_parity_q <= 1'b0;
      counter_parity_q <= '0;
      stack_parity_q <= '0;
      ir_valid_q <= 1'b0;
      beat_q <= '0;
      scalar_settling_q <= 1'b0;
      busy_q <= '0;
      fault_q <= 1'b0;
      done_q <= 1'b0;
      for (int i = 0; i < Counters; i++) begin
        counter_q[i] <= '0;
      end
      for (int i = 0; i < StackDepth; i++) begin
        stack_q[i] <= '0;
      end
    end else begin
      fault_q <= fault_q || (active && fault_now) || parity_bad || stack_overflow
          || stack_underflow;
      done_q <= finish;
      busy_q <= busy_d;
      if (!halted) begin
        call_q <= call_d;
        call_parity_q <= ^call_d;
        pc_q <= pc_d;
        pc_parity_q <= ^pc_d;
        stack_ptr_q <= stack_ptr_d;
        stack_ptr_parity_q <= ^stack_ptr_d;
        for (int i = 0; i < Counters; i++) begin
          counter_q[i] <= counter_d[i];
          counter_parity_q[i] <= ^counter_d[i];
        end
        for (int i = 0; i < StackDepth; i++) begin
          stack_q[i] <= stack_d[i];
          stack_parity_q[i] <= ^stack_d[i];
        end
        ir_valid_q <= ir_valid_d;
        ir_q <= ir_d;
        beat_q <= beat_d;
        scalar_settling_q <= scalar_settling_d;
      end
    end
  end

  // Scalar register request
  assign scalar_req_o.mode  = call_q.mode;
  assign scalar_req_o.index = counter_q[0];

  // Operand stage, register file and unit ports. The zero flags are held clear by the job's
  // secret flag from ipk_proto, which covers the register moves of a secret job before its
  // first call, and by the call state's secret flag, which stays set after a secret call until
  // the abort.
  logic  idle;
  logic  call_start;
  logic  flags_secret;
  beat_t beat;

  assign idle = (call_q.state == StateIdle);
  assign call_start = call_valid_i && call_ready_o;
  assign mul_secret_o = call_q.secret && !idle;
  assign flags_secret = call_q.secret || job_secret_i;

  always_comb begin
    beat = '0;
    beat.to_mul = to_mul;
    beat.lead = ui.lead;
    beat.opcode = ui.opcode;
    beat.mod_sel = ui.mod_sel;
    beat.dst = ui.dst;
    beat.dst2 = ui.dst2;
    beat.a = ui.a;
    beat.b = b_eff;
    beat.chunk = beat_q;
    beat.last = (beat_q == last_chunk);
    beat.read_a = uses_a;
    beat.read_b = uses_b;
    beat.imm = ui.imm;
  end

  ipk_seq_operand #(
      .Cfg         (Cfg),
      .beat_t      (beat_t),
      .scalar_rsp_t(scalar_rsp_t),
      .rf_rd_req_t (rf_rd_req_t),
      .rf_wr_t     (rf_wr_t),
      .mul_req_t   (mul_req_t),
      .mul_rsp_t   (mul_rsp_t),
      .alu_req_t   (alu_req_t),
      .alu_rsp_t   (alu_rsp_t)
  ) u_operand (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .beat_valid_i       (beat_go),
      .beat_i             (beat),
      .call_start_i       (call_start),
      .halted_i           (halted),
      .abort_i            (abort_i),
      .idle_i             (idle),
      .secret_i           (flags_secret),
      .freeze_o           (freeze),
      .empty_o            (stage_empty),
      .zero_o             (zero),
      .zero_parity_error_o(zero_parity_error),
      .scalar_rsp_i       (scalar_rsp_i),
      .host_rd_valid_i    (host_rd_valid_i),
      .host_rd_i          (host_rd_i),
      .host_rd_data_o     (host_rd_data_o),
      .host_wr_valid_i    (host_wr_valid_i),
      .host_wr_i          (host_wr_i),
      .rf_rd0_valid_o     (rf_rd0_valid_o),
      .rf_rd0_o           (rf_rd0_o),
      .rf_rd0_data_i      (rf_rd0_data_i),
      .rf_rd1_valid_o     (rf_rd1_valid_o),
      .rf_rd1_o           (rf_rd1_o),
      .rf_rd1_data_i      (rf_rd1_data_i),
      .rf_wr0_valid_o     (rf_wr0_valid_o),
      .rf_wr0_o           (rf_wr0_o),
      .rf_wr1_valid_o     (rf_wr1_valid_o),
      .rf_wr1_o           (rf_wr1_o),
      .mul_req_valid_o    (mul_req_valid_o),
      .mul_req_ready_i    (mul_req_ready_i),
      .mul_req_o          (mul_req_o),
      .mul_rsp_valid_i    (mul_rsp_valid_i),
      .mul_rsp_i          (mul_rsp_i),
      .alu_req_valid_o    (alu_req_valid_o),
      .alu_req_ready_i    (alu_req_ready_i),
      .alu_req_o          (alu_req_o),
      .alu_rsp_valid_i    (alu_rsp_valid_i),
      .alu_rsp_i          (alu_rsp_i)
  );

  // Status
  assign call_ready_o = idle && !fault_q;
  assign busy_o = !idle;
  assign done_o = done_q;
  assign fault_o = fault_q;

  // Fields that the sequencer does not use
  logic unused_inputs;

  assign unused_inputs = ^{curve_mode_i.m, curve_mode_i.k1, curve_mode_i.k2, curve_mode_i.k3,
                           curve_mode_i.pentanomial, curve_mode_i.edwards, ui.parity, ci.parity};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (host_rd_valid_i || host_wr_valid_i) |-> idle)
  else $error("register file access by ipk_proto while a call runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) call_valid_i && call_ready_o |-> entry_valid)
  else $error("call of a routine with no entry");
  // Results of an aborted call may still arrive until the next call starts
  logic after_abort_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      after_abort_q <= 1'b0;
    end else if (abort_i) begin
      after_abort_q <= 1'b1;
    end else if (call_valid_i && call_ready_o) begin
      after_abort_q <= 1'b0;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_rsp_valid_i && mul_rsp_i.last
                   |-> busy_q[mul_rsp_i.dst] || after_abort_q)
  else $error("multiplier result for a register that is not busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) alu_rsp_valid_i && alu_rsp_i.last
                   |-> busy_q[alu_rsp_i.dst] || after_abort_q)
  else $error("ALU result for a register that is not busy");
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> busy_q == '0)
  else $error("call finished with results outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_secret_i |=> zero == '0)
  else $error("zero flag set during a secret job");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({call_q, pc_q, fault_q}))
  else $error("unknown sequencer control state");
`endif

endmodule
