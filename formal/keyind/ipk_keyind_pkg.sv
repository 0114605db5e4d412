// Control trace of one core copy in the key-independence miter
package ipk_keyind_pkg;
  import ipk_pkg::*;

  localparam int unsigned Counters = 4;
  localparam int unsigned StackPtrBits = 3;

  typedef struct packed {
    // scheduler, key slot and entropy ports
    logic                         stage_wr_ready;
    logic                         stage_rd_ready;
    logic                         stage_rd_data_valid;
    logic [1:0]                   bank_free;
    logic                         dispatch_ready;
    logic                         kill_ready;
    logic                         release_ready;
    logic                         core_busy;
    logic                         done_valid;
    core_done_t                   done;
    logic                         key_req_valid;
    key_op_e                      key_op;
    key_slot_t                    key_slot;
    word_count_t                  key_word;
    context_id_t                  key_context;
    curve_id_e                    key_curve;
    key_usage_t                   key_usage;
    key_generation_t              key_generation;
    logic                         rng_ready;
    // job controller
    logic                         ram_enable;
    logic                         ram_write;
    logic [StagingAddrBits-1:0]   ram_addr;
    curve_id_e                    rom_curve;
    curve_item_e                  rom_item;
    word_count_t                  rom_word;
    logic                         cfg_valid;
    cfg_sel_e                     cfg_sel;
    word_count_t                  cfg_index;
    logic                         call_valid;
    seq_call_t                    call;
    logic                         seq_abort;
    logic                         job_secret;
    logic                         host_rd_valid;
    rf_rd_req_t                   host_rd;
    logic                         host_wr_valid;
    rf_addr_t                     host_wr_addr;
    chunk_index_t                 host_wr_chunk;
    logic [ChunkWords-1:0]        host_wr_enable;
    logic                         chk_clear;
    logic                         check_valid;
    check_req_t                   check;
    logic                         check_close;
    logic                         fail_valid;
    status_e                      fail_status;
    logic                         proto_parity_error;
    logic                         zeroize;
    logic                         mul_zeroize;
    logic                         load_valid;
    logic                         load_public;
    logic                         load_bank;
    logic                         load_cofactor;
    logic [ScalarChunkBits-1:0]   load_chunk;
    logic                         blind_start;
    // sequencer
    logic [UcodeAddrBits-1:0]     pc;
    logic                         running;
    scalar_mode_e                 call_mode;
    loop_count_t [Counters-1:0]   counters;
    logic [StackPtrBits-1:0]      stack_ptr;
    logic [IpkCfg.rf_entries-1:0] scoreboard;
    logic                         call_ready;
    logic                         busy;
    logic                         done_call;
    logic                         fault;
    scalar_req_t                  scalar_req;
    curve_mode_t                  curve_mode;
    // register file
    logic                         rd0_valid;
    rf_rd_req_t                   rd0;
    logic                         rd1_valid;
    rf_rd_req_t                   rd1;
    logic                         wr0_valid;
    rf_addr_t                     wr0_addr;
    chunk_index_t                 wr0_chunk;
    logic [ChunkWords-1:0]        wr0_enable;
    logic                         wr1_valid;
    rf_addr_t                     wr1_addr;
    chunk_index_t                 wr1_chunk;
    logic [ChunkWords-1:0]        wr1_enable;
    // multiplier
    logic                         mul_cfg_busy;
    logic                         mul_req_valid;
    logic                         mul_req_ready;
    logic                         mul_lead;
    mod_sel_e                     mul_mod_sel;
    logic                         mul_plain;
    rf_addr_t                     mul_dst;
    chunk_index_t                 mul_chunk;
    logic                         mul_last;
    logic                         mul_rsp_valid;
    rf_addr_t                     mul_rsp_dst;
    chunk_index_t                 mul_rsp_chunk;
    logic                         mul_rsp_last;
    logic                         mul_secret;
    logic                         row_issue;
    logic                         row_dummy;
    // ALU
    logic                         alu_cfg_busy;
    logic                         alu_req_valid;
    logic                         alu_req_ready;
    alu_op_e                      alu_op;
    mod_sel_e                     alu_mod_sel;
    rf_addr_t                     alu_dst;
    rf_addr_t                     alu_dst2;
    chunk_index_t                 alu_chunk;
    logic                         alu_last;
    logic                         alu_rsp_valid;
    rf_addr_t                     alu_rsp_dst;
    chunk_index_t                 alu_rsp_chunk;
    logic                         alu_rsp_last;
    logic                         flags_valid;
    // scalar register
    logic                         rand_ready;
    logic                         blind_busy;
    loop_count_t                  slots;
    logic                         scalar_parity_error;
  } control_t;

endpackage
