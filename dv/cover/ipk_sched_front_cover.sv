// Descriptor errors as the scheduler front end finds them, bound into ipk_sched_front
module ipk_sched_front_cover
  import ipk_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic         [3:0] state_q,
    input word_t        [7:0] desc_q,
    input logic               stopped,
    input logic               fields_bad,
    input logic               key_policy_bad,
    input logic               op_sign_verify,
    input logic               op_writer,
    input logic               slot_named,
    input logic               curve_loaded,
    input logic               header_inside,
    input logic               header_bad,
    input logic               data_beat,
    input logic               data_last,
    input logic               data_error_q,
    input dma_rd_data_t       rd_data_i,
    input logic               table_inside,
    input logic               operand_inside,
    input logic               result_inside
);

  // Front-end states, as in ipk_sched_front
  localparam logic [3:0] StateDescData = 4'd3;
  localparam logic [3:0] StateDecode = 4'd4;
  localparam logic [3:0] StateHeaderCmd = 4'd5;
  localparam logic [3:0] StateHeaderData = 4'd6;
  localparam logic [3:0] StateClaim = 4'd8;

  logic check;
  logic [7:0] opcode;
  logic [7:0] curve;
  logic [7:0] flags;
  logic [7:0] slot;
  logic [15:0] digest_bits;
  logic address_high;
  logic address_unaligned;
  logic reserved_set;

  assign check = state_q == StateDecode && !stopped;
  assign opcode = desc_q[0][7:0];
  assign curve = desc_q[0][15:8];
  assign flags = desc_q[0][23:16];
  assign slot = desc_q[0][31:24];
  assign digest_bits = desc_q[0][47:32];
  assign address_high = desc_q[2][63:AxiAddrBits] != '0 || desc_q[3][63:AxiAddrBits] != '0 ||
      desc_q[4][63:AxiAddrBits] != '0;
  assign address_unaligned = desc_q[2][2:0] != '0 || desc_q[3][2:0] != '0 || desc_q[4][2:0] != '0;
  assign reserved_set = desc_q[0][63:48] != '0 || flags[7:3] != '0 || slot[7:5] != '0 ||
      desc_q[1][63:32] != '0 || desc_q[5] != '0 || desc_q[6] != '0 || desc_q[7] != '0;

  // Field errors, each seen with the descriptor check failing
  desc_opcode_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && opcode > OpPointMul);
  desc_curve_unknown :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && fields_bad && curve > CurveB283);
  desc_reserved_set :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && fields_bad && reserved_set);
  desc_address_high :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && fields_bad && address_high);
  desc_address_unaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && fields_bad && address_unaligned);
  desc_key_in_slot_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && flags[0] && opcode != OpEcdsaSign && opcode != OpEcdh);
  desc_usage_missing :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && op_writer && flags[2:1] == '0);
  desc_usage_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && !op_writer && flags[2:1] != '0);
  desc_slot_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && !slot_named && slot != '0);
  desc_digest_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && op_sign_verify && (digest_bits == '0 || digest_bits > 16'd576));
  desc_digest_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && !op_sign_verify && digest_bits != '0);
  desc_curve_addr_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && (!curve_loaded || opcode == OpNop) && desc_q[4] != '0);
  desc_operand_addr_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && (opcode == OpKeyGen || opcode == OpNop) && desc_q[2] != '0);
  desc_result_addr_unused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && (opcode == OpEcdsaVerify || opcode == OpNop) && desc_q[3] != '0);
  desc_nop_curve :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      check && fields_bad && opcode == OpNop && curve != '0);

  // Later descriptor checks
  desc_key_policy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && !fields_bad && key_policy_bad);
  desc_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateDescData && data_last && (data_error_q || rd_data_i.error));
  header_outside :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateHeaderCmd && !header_inside);
  header_read_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateHeaderData && data_beat && rd_data_i.error);
  header_invalid :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateHeaderData && data_beat && !rd_data_i.error && header_bad);
  range_table :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateClaim && !stopped && !table_inside);
  range_operand :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateClaim && !stopped && table_inside && !operand_inside);
  range_result :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StateClaim && !stopped && table_inside && operand_inside && !result_inside);

endmodule

bind ipk_sched_front ipk_sched_front_cover u_front_cover (.*);
