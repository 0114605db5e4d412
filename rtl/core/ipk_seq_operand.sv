// Operand stage of the sequencer.
// A beat issued by ipk_seq reads its operand chunks from the register file here and reaches
// ipk_mul or ipk_alu one cycle later from the operand stage. While its unit is not ready the
// stage freezes and repeats its reads. Results go back to the register file on two write ports,
// which ipk_proto shares while no call runs, and a zero flag per register is formed from the
// chunks as they are written.
module ipk_seq_operand
  import ipk_pkg::*;
  import ipk_seq_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type beat_t = ipk_seq_pkg::beat_t,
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

    // Issue
    input  logic  beat_valid_i,
    input  beat_t beat_i,
    input  logic  call_start_i,
    input  logic  halted_i,
    input  logic  abort_i,
    input  logic  idle_i,
    input  logic  secret_i,
    output logic  freeze_o,
    output logic  empty_o,

    // Zero flags
    output logic [Cfg.rf_entries-1:0] zero_o,
    output logic                      zero_parity_error_o,

    // Scalar shares for the masked select
    input scalar_rsp_t scalar_rsp_i,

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

    // ALU
    output logic     alu_req_valid_o,
    input  logic     alu_req_ready_i,
    output alu_req_t alu_req_o,
    input  logic     alu_rsp_valid_i,
    input  alu_rsp_t alu_rsp_i
);

  localparam int unsigned Registers = Cfg.rf_entries;
  localparam int unsigned CompareWaitBits = 3;

  logic o_valid_q, o_valid_d;
  beat_t o_q, o_d;
  logic [CompareWaitBits-1:0] compare_wait_q;
  logic [Registers-1:0] zero_q, zero_d;
  logic zero_parity_q;
  logic freeze;

  assign freeze = o_valid_q && (o_q.to_mul ? !mul_req_ready_i : !alu_req_ready_i);

  // Operand stage
  always_comb begin
    o_valid_d = freeze ? o_valid_q : 1'b0;
    o_d = o_q;
    if (beat_valid_i) begin
      o_valid_d = 1'b1;
      o_d = beat_i;
    end
    if (call_start_i) begin
      o_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      o_valid_q <= 1'b0;
      o_q <= '0;
      compare_wait_q <= '0;
    end else if (abort_i) begin
      o_valid_q <= 1'b0;
      compare_wait_q <= '0;
    end else begin
      // Compare flags reach ipk_chk a few cycles after the last chunk, and a call
      // must not finish before they are out
      if (alu_req_valid_o && alu_req_ready_i && o_q.opcode == OpcCmp && o_q.last) begin
        compare_wait_q <= CompareWaitBits'(o_q.chunk) + CompareWaitBits'(3);
      end else if (compare_wait_q != '0) begin
        compare_wait_q <= compare_wait_q - 1'b1;
      end
      if (!halted_i) begin
        o_valid_q <= o_valid_d;
        o_q <= o_d;
      end else if (o_valid_q && !freeze) begin
        // A fault stops new beats, but the beat already offered to a unit stays until taken
        o_valid_q <= 1'b0;
      end
    end
  end

  assign freeze_o = freeze;
  assign empty_o  = !o_valid_q && (compare_wait_q == '0);

  // Register file reads, repeated from the operand stage while it is frozen
  logic read_a;
  logic read_b;
  rf_addr_t read_a_addr;
  rf_addr_t read_b_addr;
  chunk_index_t read_chunk;

  assign read_a = freeze ? o_q.read_a : (beat_valid_i && beat_i.read_a);
  assign read_b = freeze ? o_q.read_b : (beat_valid_i && beat_i.read_b);
  assign read_a_addr = freeze ? o_q.a : beat_i.a;
  assign read_b_addr = freeze ? o_q.b : beat_i.b;
  assign read_chunk = freeze ? o_q.chunk : beat_i.chunk;

  always_comb begin
    rf_rd0_valid_o = read_a;
    rf_rd0_o.addr  = read_a_addr;
    rf_rd0_o.chunk = read_chunk;
    if (idle_i) begin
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
    if (idle_i) begin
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
  assign mul_req_o.lead = o_q.lead;
  assign mul_req_o.mod_sel = o_q.mod_sel;
  assign mul_req_o.plain = 1'b0;
  assign mul_req_o.dst = o_q.dst;
  assign mul_req_o.chunk = o_q.chunk;
  assign mul_req_o.last = o_q.last;
  assign mul_req_o.a = rf_rd0_data_i;
  assign mul_req_o.b = rf_rd1_data_i;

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

  // Register zero flags. Chunk 0 starts a value and every later chunk can only clear the flag.
  // A host write with some words disabled leaves the value unknown, and counts as nonzero.
  // From a secret call to the end of its job the write data is held off the compare and the
  // flags stay clear, because no flag may follow a secret value and no value branch runs there.
  chunk_t wr0_data;
  chunk_t wr1_data;
  logic   wr0_zero;
  logic   wr1_zero;

  assign wr0_data = secret_i ? '0 : rf_wr0_o.data;
  assign wr1_data = secret_i ? '0 : rf_wr1_o.data;
  assign wr0_zero = (wr0_data == '0);
  assign wr1_zero = (wr1_data == '0) && (&rf_wr1_o.word_enable);

  always_comb begin
    zero_d = zero_q;
    if (secret_i) begin
      zero_d = '0;
    end else begin
      if (rf_wr0_valid_o) begin
        zero_d[rf_wr0_o.addr] = wr0_zero && (rf_wr0_o.chunk == '0 || zero_q[rf_wr0_o.addr]);
      end
      if (rf_wr1_valid_o) begin
        zero_d[rf_wr1_o.addr] = wr1_zero && (rf_wr1_o.chunk == '0 || zero_q[rf_wr1_o.addr]);
      end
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

  assign zero_o = zero_q;
  assign zero_parity_error_o = ^{zero_q, zero_parity_q};

  // Fields that ipk_seq reads
  logic unused_fields;

  assign unused_fields = ^{scalar_rsp_i.public_bits, mul_rsp_i.last, mul_rsp_i.carry_word,
                           alu_rsp_i.last};

`ifndef SYNTHESIS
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) secret_i |=> zero_q == '0)
  else $error("zero flag set during a secret call");
`endif

endmodule
