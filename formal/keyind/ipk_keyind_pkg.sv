// Control trace of one core copy in the key-independence miter
package ipk_keyind_pkg;
  import ipk_pkg::*;

  localparam int unsigned Counters = 4;
  localparam int unsigned StackPtrBits = 3;

  typedef struct packed {
    // sequencer
    logic [UcodeAddrBits-1:0]  pc;
    logic                      running;
    scalar_mode_e              call_mode;
    loop_count_t [Counters-1:0] counters;
    logic [StackPtrBits-1:0]   stack_ptr;
    logic [IpkCfg.rf_entries-1:0] scoreboard;
    logic                      call_ready;
    logic                      busy;
    logic                      done;
    logic                      fault;
    scalar_req_t               scalar_req;
    curve_mode_t               curve_mode;
    // register file
    logic                      rd0_valid;
    rf_rd_req_t                rd0;
    logic                      rd1_valid;
    rf_rd_req_t                rd1;
    logic                      wr0_valid;
    rf_addr_t                  wr0_addr;
    chunk_index_t              wr0_chunk;
    logic [ChunkWords-1:0]     wr0_enable;
    logic                      wr1_valid;
    rf_addr_t                  wr1_addr;
    chunk_index_t              wr1_chunk;
    logic [ChunkWords-1:0]     wr1_enable;
    // multiplier
    logic                      mul_cfg_busy;
    logic                      mul_req_valid;
    logic                      mul_req_ready;
    logic                      mul_lead;
    mod_sel_e                  mul_mod_sel;
    logic                      mul_plain;
    rf_addr_t                  mul_dst;
    chunk_index_t              mul_chunk;
    logic                      mul_last;
    logic                      mul_rsp_valid;
    rf_addr_t                  mul_rsp_dst;
    chunk_index_t              mul_rsp_chunk;
    logic                      mul_rsp_last;
    logic                      mul_secret;
    logic                      row_issue;
    logic                      row_dummy;
    // ALU
    logic                      alu_cfg_busy;
    logic                      alu_req_valid;
    logic                      alu_req_ready;
    alu_op_e                   alu_op;
    mod_sel_e                  alu_mod_sel;
    rf_addr_t                  alu_dst;
    rf_addr_t                  alu_dst2;
    chunk_index_t              alu_chunk;
    logic                      alu_last;
    logic                      alu_rsp_valid;
    rf_addr_t                  alu_rsp_dst;
    chunk_index_t              alu_rsp_chunk;
    logic                      alu_rsp_last;
    logic                      flags_valid;
    // scalar register
    logic                      rand_ready;
    logic                      blind_busy;
    loop_count_t               slots;
    logic                      scalar_parity_error;
  } control_t;

endpackage
