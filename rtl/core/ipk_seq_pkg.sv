// Microcode formats of the sequencer, shared by ipk_seq and its operand stage
package ipk_seq_pkg;
  import ipk_pkg::*;

  localparam int unsigned AddrBits = UcodeAddrBits;
  localparam int unsigned InstrBits = 48;
  localparam int unsigned ImmBits = 16;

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
    logic               lead;
    logic [2:0]         reserved;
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
    logic               lead;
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

endpackage
