// Microcoded sequencer of one core.
// We fetch from the microcode ROM into an issue register, check the scoreboard there, and
// read the operand chunks of a unit instruction from the register file one chunk a cycle.
// The chunks reach ipk_mul or ipk_alu one cycle later from the operand stage, which freezes
// the whole pipe while its unit is not ready. Control state carries parity, and any mismatch
// stops issue and raises fault_o until ipk_proto aborts the call. A zero flag per register,
// formed from the chunks as they are written, lets public calls branch on a value.
module ipk_seq
  import ipk_pkg::*;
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

  localparam int unsigned AddrBits = UcodeAddrBits;
  localparam int unsigned Registers = Cfg.rf_entries;
  localparam int unsigned Counters = 4;
  localparam int unsigned StackDepth = 4;
  localparam int unsigned StackPtrBits = $clog2(StackDepth + 1);
  localparam int unsigned InstrBits = 48;
  localparam int unsigned ImmBits = 16;
  localparam int unsigned CompareWaitBits = 3;

  typedef logic [AddrBits-1:0] ucode_addr_t;
  typedef logic [InstrBits-1:0] instr_t;

  typedef enum logic [4:0] {
    OpcNop  = 5'd0,
    OpcMul  = 5'd1,
    OpcAdd  = 5'd2,
    OpcSub  = 5'd3,
    OpcDbl  = 5'd4,
    OpcXor  = 5'd5,
    OpcSqr  = 5'd6,
    OpcMov  = 5'd7,
    OpcSel  = 5'd8,
    OpcSwap = 5'd9,
    OpcCmp  = 5'd10,
    OpcLdi  = 5'd11,
    OpcJmp  = 5'd16,
    OpcCall = 5'd17,
    OpcRet  = 5'd18,
    OpcLoop = 5'd19,
    OpcSetc = 5'd20,
    OpcScal = 5'd21,
    OpcSync = 5'd22,
    OpcEnd  = 5'd23
  } opcode_e;

  typedef enum logic [3:0] {
    CondAlways  = 4'd0,
    CondZero    = 4'd1,
    CondNonzero = 4'd2,
    CondFlag    = 4'd3,
    CondNoflag  = 4'd4,
    CondBinary  = 4'd5,
    CondPrime   = 4'd6,
    CondPair    = 4'd7,
    CondRzero   = 4'd8,
    CondRnonzero = 4'd9
  } cond_e;

  typedef enum logic {
    StateIdle = 1'b0,
    StateRun  = 1'b1
  } state_e;

  // Fields of the issue register
  typedef struct packed {
    logic               parity;
    opcode_e            opcode;
    mod_sel_e           mod_sel;
    rf_addr_t           dst;
    rf_addr_t           a;
    rf_addr_t           b;
    rf_addr_t           dst2;
    logic               window;
    logic [3:0]         reserved;
    logic [ImmBits-1:0] imm;
  } unit_instr_t;

  typedef struct packed {
    logic        parity;
    opcode_e     opcode;
    cond_e       cond;
    logic [1:0]  sel;
    ucode_addr_t target;
    loop_count_t imm;
    logic        bound;
    logic [14:0] reserved;
  } ctrl_instr_t;

  // Operand stage contents, one chunk of one instruction
  typedef struct packed {
    logic               to_mul;
    opcode_e            opcode;
    mod_sel_e           mod_sel;
    rf_addr_t           dst;
    rf_addr_t           dst2;
    rf_addr_t           a;
    rf_addr_t           b;
    chunk_index_t       chunk;
    logic               last;
    logic               read_a;
    logic               read_b;
    logic [ImmBits-1:0] imm;
  } beat_t;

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
  logic o_valid_q, o_valid_d;
  beat_t o_q, o_d;
  logic [Registers-1:0] busy_q, busy_d;
  logic [CompareWaitBits-1:0] compare_wait_q;
  logic [Registers-1:0] zero_q, zero_d;
  logic zero_parity_q;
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
                    || (^{zero_q, zero_parity_q});
  assign rom_bad = ir_valid_q && (^ir_q);
  assign misuse = ir_valid_q && (illegal || (is_unit && ui.reserved != '0)
                || (is_ctrl && ci.reserved != '0)
                || (call_q.secret && uses_public && call_q.mode == PublicPair)
                || (call_q.secret && is_ctrl && ci.opcode == OpcJmp && ci.cond == CondPair)
                || (call_q.secret && value_branch));
  assign fault_now = parity_bad || rom_bad || misuse;
  assign halted = fault_q || fault_now;

  // Issue conditions
  logic freeze;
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
  assign freeze = o_valid_q && (o_q.to_mul ? !mul_req_ready_i : !alu_req_ready_i);
  assign hazard = (uses_a && busy_q[ui.a]) || (uses_b && busy_q[b_eff])
                || (has_dst && busy_q[ui.dst]) || (has_dst2 && busy_q[ui.dst2]);
  assign settle_wait = uses_public && scalar_settling_q;
  assign drained = (busy_q == '0) && !o_valid_q && (compare_wait_q == '0);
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
      CondRzero:    cond_true = zero_q[branch_reg];
      CondRnonzero: cond_true = !zero_q[branch_reg];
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
    o_valid_d = o_valid_q;
    o_d = o_q;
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

    // Operand stage
    if (!freeze) begin
      o_valid_d = 1'b0;
    end

    // Unit instruction beats
    if (beat_go) begin
      o_valid_d = 1'b1;
      o_d.to_mul = to_mul;
      o_d.opcode = ui.opcode;
      o_d.mod_sel = ui.mod_sel;
      o_d.dst = ui.dst;
      o_d.dst2 = ui.dst2;
      o_d.a = ui.a;
      o_d.b = b_eff;
      o_d.chunk = beat_q;
      o_d.last = (beat_q == last_chunk);
      o_d.read_a = uses_a;
      o_d.read_b = uses_b;
      o_d.imm = ui.imm;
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
      o_d = '0;
      beat_d = '0;
      stack_ptr_d = '0;
      for (int i = 0; i < Counters; i++) begin
        counter_d[i] = '0;
      end
      scalar_settling_d = 1'b1;
    end
  end

  // Register zero flags. Chunk 0 starts a value and every later chunk can only clear the flag.
  // A host write with some words disabled leaves the value unknown, and counts as nonzero.
  logic wr0_zero;
  logic wr1_zero;

  assign wr0_zero = (rf_wr0_o.data == '0);
  assign wr1_zero = (rf_wr1_o.data == '0) && (&rf_wr1_o.word_enable);

  always_comb begin
    zero_d = zero_q;
    if (rf_wr0_valid_o) begin
      zero_d[rf_wr0_o.addr] = wr0_zero && (rf_wr0_o.chunk == '0 || zero_q[rf_wr0_o.addr]);
    end
    if (rf_wr1_valid_o) begin
      zero_d[rf_wr1_o.addr] = wr1_zero && (rf_wr1_o.chunk == '0 || zero_q[rf_wr1_o.addr]);
    end
    // A secret call never branches on data, and its values must not reach control state
    if (mul_secret_o) begin
      zero_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zero_q <= '0;
      zero_parity_q <= 1'b0;
    end else begin
      zero_q <= zero_d;
      zero_parity_q <= ^zero_d;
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
      o_valid_q <= 1'b0;
      o_q <= '0;
      busy_q <= '0;
      compare_wait_q <= '0;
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
      o_valid_q <= 1'b0;
      busy_q <= '0;
      compare_wait_q <= '0;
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
      // Compare flags reach ipk_chk a few cycles after the last chunk, and a call
      // must not finish before they are out
      if (alu_req_valid_o && alu_req_ready_i && o_q.opcode == OpcCmp && o_q.last) begin
        compare_wait_q <= CompareWaitBits'(o_q.chunk) + CompareWaitBits'(3);
      end else if (compare_wait_q != '0) begin
        compare_wait_q <= compare_wait_q - 1'b1;
      end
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
        o_valid_q <= o_valid_d;
        o_q <= o_d;
      end else if (o_valid_q && !freeze) begin
        // A fault stops new beats, but the beat already offered to a unit stays until taken
        o_valid_q <= 1'b0;
      end
    end
  end

  // Scalar register request
  assign scalar_req_o.mode  = call_q.mode;
  assign scalar_req_o.index = counter_q[0];

  // Register file reads, repeated from the operand stage while it is frozen
  logic idle;
  logic read_a;
  logic read_b;
  rf_addr_t read_a_addr;
  rf_addr_t read_b_addr;
  chunk_index_t read_chunk;

  assign idle = (call_q.state == StateIdle);
  assign read_a = freeze ? o_q.read_a : (beat_go && uses_a);
  assign read_b = freeze ? o_q.read_b : (beat_go && uses_b);
  assign read_a_addr = freeze ? o_q.a : ui.a;
  assign read_b_addr = freeze ? o_q.b : b_eff;
  assign read_chunk = freeze ? o_q.chunk : beat_q;

  always_comb begin
    rf_rd0_valid_o = read_a;
    rf_rd0_o.addr  = read_a_addr;
    rf_rd0_o.chunk = read_chunk;
    if (idle) begin
      rf_rd0_valid_o = host_rd_valid_i;
      rf_rd0_o = host_rd_i;
    end
  end

  assign rf_rd1_valid_o = read_b;
  assign rf_rd1_o.addr = read_b_addr;
  assign rf_rd1_o.chunk = read_chunk;
  assign host_rd_data_o = rf_rd0_data_i;

  // Register file writes. The address fields are zero without a result, so the units' stale
  // outputs from an earlier call never show on the write ports.
  assign rf_wr0_valid_o = mul_rsp_valid_i;
  assign rf_wr0_o.addr = mul_rsp_valid_i ? mul_rsp_i.dst : '0;
  assign rf_wr0_o.chunk = mul_rsp_valid_i ? mul_rsp_i.chunk : '0;
  assign rf_wr0_o.word_enable = {ChunkWords{mul_rsp_valid_i}};
  assign rf_wr0_o.data = mul_rsp_i.data;

  always_comb begin
    rf_wr1_valid_o = alu_rsp_valid_i;
    rf_wr1_o.addr = alu_rsp_valid_i ? alu_rsp_i.dst : '0;
    rf_wr1_o.chunk = alu_rsp_valid_i ? alu_rsp_i.chunk : '0;
    rf_wr1_o.word_enable = {ChunkWords{alu_rsp_valid_i}};
    rf_wr1_o.data = alu_rsp_i.data;
    if (idle) begin
      rf_wr1_valid_o = host_wr_valid_i;
      rf_wr1_o = host_wr_i;
    end
  end

  // Unit requests
  logic   secret_select;
  chunk_t imm_chunk;

  assign secret_select = (o_q.opcode == OpcSel) || (o_q.opcode == OpcSwap);
  assign imm_chunk = (o_q.chunk == '0) ? chunk_t'(o_q.imm) : '0;

  assign mul_req_valid_o = o_valid_q && o_q.to_mul;
  assign mul_req_o.mod_sel = o_q.mod_sel;
  assign mul_req_o.plain = 1'b0;
  assign mul_req_o.dst = o_q.dst;
  assign mul_req_o.chunk = o_q.chunk;
  assign mul_req_o.last = o_q.last;
  assign mul_req_o.a = rf_rd0_data_i;
  assign mul_req_o.b = rf_rd1_data_i;
  assign mul_secret_o = call_q.secret && !idle;

  always_comb begin
    unique case (o_q.opcode)
      OpcAdd:  alu_req_o.op = AluAdd;
      OpcSub:  alu_req_o.op = AluSub;
      OpcDbl:  alu_req_o.op = AluDouble;
      OpcXor:  alu_req_o.op = AluXor;
      OpcSqr:  alu_req_o.op = AluSquare;
      OpcSel:  alu_req_o.op = AluSelect;
      OpcSwap: alu_req_o.op = AluSwap;
      OpcCmp:  alu_req_o.op = AluCmp;
      default: alu_req_o.op = AluMove;
    endcase
  end

  assign alu_req_valid_o = o_valid_q && !o_q.to_mul;
  assign alu_req_o.mod_sel = o_q.mod_sel;
  assign alu_req_o.dst = o_q.dst;
  assign alu_req_o.dst2 = o_q.dst2;
  assign alu_req_o.chunk = o_q.chunk;
  assign alu_req_o.last = o_q.last;
  assign alu_req_o.share0 = secret_select && scalar_rsp_i.share0;
  assign alu_req_o.share1 = secret_select && scalar_rsp_i.share1;
  assign alu_req_o.a = (o_q.opcode == OpcLdi) ? imm_chunk : rf_rd0_data_i;
  assign alu_req_o.b = rf_rd1_data_i;

  // Status
  assign call_ready_o = idle && !fault_q;
  assign busy_o = !idle;
  assign done_o = done_q;
  assign fault_o = fault_q;

  // Fields that the sequencer does not use
  logic unused_inputs;

  assign unused_inputs = ^{curve_mode_i.m, curve_mode_i.k1, curve_mode_i.k2, curve_mode_i.k3,
                           curve_mode_i.pentanomial, mul_rsp_i.carry_word, ui.parity, ci.parity};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) (host_rd_valid_i || host_wr_valid_i) |-> idle)
  else $error("register file access by ipk_proto while a call runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni) call_valid_i && call_ready_o |-> entry_valid)
  else $error("call of a routine with no entry");
  // An abort drops the offered beat, and ipk_proto zeroizes the units with it
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i) mul_req_valid_o && !mul_req_ready_i
                   |=> mul_req_valid_o && $stable(
      mul_req_o
  ))
  else $error("multiplier request changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i) alu_req_valid_o && !alu_req_ready_i
                   |=> alu_req_valid_o && $stable(
      alu_req_o
  ))
  else $error("ALU request changed while stalled");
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({call_q, pc_q, fault_q}))
  else $error("unknown sequencer control state");
`endif

endmodule
