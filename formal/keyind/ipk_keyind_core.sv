// One copy of a core for the key-independence miter: ipk_core with its job controller, and
// control_o gathering every control, address, write-enable and select signal of the copy. Data
// and share bits are left out, and a payload field counts only while its valid is high,
// because no unit reads it otherwise.
module ipk_keyind_core
  import ipk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Staging and dispatch
    input logic           stage_wr_valid_i,
    input stage_wr_t      stage_wr_i,
    input logic           stage_rd_valid_i,
    input stage_rd_req_t  stage_rd_i,
    input logic           dispatch_valid_i,
    input dispatch_cmd_t  dispatch_i,
    input logic           kill_valid_i,
    input dispatch_kill_t kill_i,
    input logic           done_ready_i,
    input logic           release_valid_i,
    input logic           release_bank_i,

    // Key slots and entropy
    input logic     key_req_ready_i,
    input logic     key_rsp_valid_i,
    input key_rsp_t key_rsp_i,
    input logic     rng_valid_i,
    input rng_rsp_t rng_i,
    input logic     entropy_fail_i,

    output ipk_keyind_pkg::control_t control_o
);

  logic stage_wr_ready;
  logic stage_rd_ready;
  logic stage_rd_data_valid;
  logic [1:0] bank_free;
  logic dispatch_ready;
  logic kill_ready;
  logic done_valid;
  core_done_t done;
  logic release_ready;
  logic key_req_valid;
  logic rng_ready;
  logic busy;
  key_req_t key_req;
  stage_rd_data_t stage_rd_data;
  logic row_issue;
  logic row_dummy;

  ipk_core u_core (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .stage_wr_valid_i     (stage_wr_valid_i),
      .stage_wr_ready_o     (stage_wr_ready),
      .stage_wr_i           (stage_wr_i),
      .stage_rd_valid_i     (stage_rd_valid_i),
      .stage_rd_ready_o     (stage_rd_ready),
      .stage_rd_i           (stage_rd_i),
      .stage_rd_data_valid_o(stage_rd_data_valid),
      .stage_rd_data_o      (stage_rd_data),
      .bank_free_o          (bank_free),
      .dispatch_valid_i     (dispatch_valid_i),
      .dispatch_ready_o     (dispatch_ready),
      .dispatch_i           (dispatch_i),
      .kill_valid_i         (kill_valid_i),
      .kill_ready_o         (kill_ready),
      .kill_i               (kill_i),
      .done_valid_o         (done_valid),
      .done_ready_i         (done_ready_i),
      .done_o               (done),
      .release_valid_i      (release_valid_i),
      .release_ready_o      (release_ready),
      .release_bank_i       (release_bank_i),
      .busy_o               (busy),
      .key_req_valid_o      (key_req_valid),
      .key_req_ready_i      (key_req_ready_i),
      .key_req_o            (key_req),
      .key_rsp_valid_i      (key_rsp_valid_i),
      .key_rsp_i            (key_rsp_i),
      .rng_valid_i          (rng_valid_i),
      .rng_ready_o          (rng_ready),
      .rng_i                (rng_i),
      .entropy_fail_i       (entropy_fail_i),
      .row_issue_o          (row_issue),
      .row_dummy_o          (row_dummy)
  );

  // Control trace
  ipk_keyind_pkg::control_t control;

  always_comb begin
    control = '0;

    // scheduler, key slot and entropy ports
    control.stage_wr_ready = stage_wr_ready;
    control.stage_rd_ready = stage_rd_ready;
    control.stage_rd_data_valid = stage_rd_data_valid;
    control.bank_free = bank_free;
    control.dispatch_ready = dispatch_ready;
    control.kill_ready = kill_ready;
    control.release_ready = release_ready;
    control.core_busy = busy;
    control.done_valid = done_valid;
    if (done_valid) begin
      control.done = done;
    end
    control.key_req_valid = key_req_valid;
    if (key_req_valid) begin
      control.key_op = key_req.op;
      control.key_slot = key_req.slot;
      control.key_word = key_req.word;
      control.key_context = key_req.context_id;
      control.key_curve = key_req.curve;
      control.key_usage = key_req.usage;
      control.key_generation = key_req.generation;
    end
    control.rng_ready  = rng_ready;

    // job controller
    control.ram_enable = u_core.u_proto.u_stage.ram_enable;
    control.ram_write  = u_core.u_proto.u_stage.ram_write;
    control.ram_addr   = u_core.u_proto.u_stage.ram_addr;
    control.rom_curve  = u_core.rom_curve;
    control.rom_item   = u_core.rom_item;
    control.rom_word   = u_core.rom_word;
    control.cfg_valid  = u_core.cfg_valid;
    if (u_core.cfg_valid) begin
      control.cfg_sel   = u_core.cfg.sel;
      control.cfg_index = u_core.cfg.index;
    end
    control.call_valid = u_core.call_valid;
    if (u_core.call_valid) begin
      control.call = u_core.call;
    end
    control.seq_abort = u_core.seq_abort;
    control.job_secret = u_core.job_secret;
    control.host_rd_valid = u_core.host_rd_valid;
    if (u_core.host_rd_valid) begin
      control.host_rd = u_core.host_rd;
    end
    control.host_wr_valid = u_core.host_wr_valid;
    if (u_core.host_wr_valid) begin
      control.host_wr_addr   = u_core.host_wr.addr;
      control.host_wr_chunk  = u_core.host_wr.chunk;
      control.host_wr_enable = u_core.host_wr.word_enable;
    end
    control.chk_clear   = u_core.chk_clear;
    control.check_valid = u_core.check_valid;
    if (u_core.check_valid) begin
      control.check = u_core.check;
    end
    control.check_close = u_core.check_close;
    control.fail_valid  = u_core.fail_valid;
    if (u_core.fail_valid) begin
      control.fail_status = u_core.fail_status;
    end
    control.proto_parity_error = u_core.proto_parity_error;
    control.zeroize = u_core.zeroize;
    control.mul_zeroize = u_core.mul_zeroize;
    control.load_valid = u_core.u_proto.scalar_load;
    if (u_core.u_proto.scalar_load) begin
      control.load_public = u_core.u_proto.u_scalar.load_public_i;
      control.load_bank = u_core.u_proto.u_scalar.load_bank_i;
      control.load_cofactor = u_core.u_proto.u_scalar.load_cofactor_i;
      control.load_chunk = u_core.u_proto.scalar_chunk;
    end
    control.blind_start = u_core.u_proto.scalar_blind_start;

    // sequencer
    control.pc = u_core.u_seq.pc_q;
    control.running = u_core.u_seq.call_q.state;
    control.call_mode = u_core.u_seq.call_q.mode;
    for (int i = 0; i < ipk_keyind_pkg::Counters; i++) begin
      control.counters[i] = u_core.u_seq.counter_q[i];
    end
    control.stack_ptr = u_core.u_seq.stack_ptr_q;
    control.scoreboard = u_core.u_seq.busy_q;
    control.call_ready = u_core.call_ready;
    control.busy = u_core.seq_busy;
    control.done_call = u_core.seq_done;
    control.fault = u_core.seq_fault;
    control.scalar_req = u_core.scalar_req;
    control.curve_mode = u_core.curve_mode;

    // register file
    control.rd0_valid = u_core.rf_rd_valid[0];
    control.rd0 = u_core.rf_rd_valid[0] ? u_core.rf_rd[0] : '0;
    control.rd1_valid = u_core.rf_rd_valid[1];
    control.rd1 = u_core.rf_rd_valid[1] ? u_core.rf_rd[1] : '0;
    control.wr0_valid = u_core.rf_wr_valid[0];
    if (u_core.rf_wr_valid[0]) begin
      control.wr0_addr   = u_core.rf_wr[0].addr;
      control.wr0_chunk  = u_core.rf_wr[0].chunk;
      control.wr0_enable = u_core.rf_wr[0].word_enable;
    end
    control.wr1_valid = u_core.rf_wr_valid[1];
    if (u_core.rf_wr_valid[1]) begin
      control.wr1_addr   = u_core.rf_wr[1].addr;
      control.wr1_chunk  = u_core.rf_wr[1].chunk;
      control.wr1_enable = u_core.rf_wr[1].word_enable;
    end

    // multiplier
    control.mul_cfg_busy  = u_core.mul_cfg_busy;
    control.mul_req_valid = u_core.mul_req_valid;
    control.mul_req_ready = u_core.mul_req_ready;
    if (u_core.mul_req_valid) begin
      control.mul_lead = u_core.mul_req.lead;
      control.mul_mod_sel = u_core.mul_req.mod_sel;
      control.mul_plain = u_core.mul_req.plain;
      control.mul_dst = u_core.mul_req.dst;
      control.mul_chunk = u_core.mul_req.chunk;
      control.mul_last = u_core.mul_req.last;
    end
    control.mul_rsp_valid = u_core.mul_rsp_valid;
    if (u_core.mul_rsp_valid) begin
      control.mul_rsp_dst   = u_core.mul_rsp.dst;
      control.mul_rsp_chunk = u_core.mul_rsp.chunk;
      control.mul_rsp_last  = u_core.mul_rsp.last;
    end
    control.mul_secret = u_core.mul_secret;
    control.row_issue = row_issue;
    control.row_dummy = row_dummy;

    // ALU
    control.alu_cfg_busy = u_core.alu_cfg_busy;
    control.alu_req_valid = u_core.alu_req_valid;
    control.alu_req_ready = u_core.alu_req_ready;
    if (u_core.alu_req_valid) begin
      control.alu_op = u_core.alu_req.op;
      control.alu_mod_sel = u_core.alu_req.mod_sel;
      control.alu_dst = u_core.alu_req.dst;
      control.alu_dst2 = u_core.alu_req.dst2;
      control.alu_chunk = u_core.alu_req.chunk;
      control.alu_last = u_core.alu_req.last;
    end
    control.alu_rsp_valid = u_core.alu_rsp_valid;
    if (u_core.alu_rsp_valid) begin
      control.alu_rsp_dst   = u_core.alu_rsp.dst;
      control.alu_rsp_chunk = u_core.alu_rsp.chunk;
      control.alu_rsp_last  = u_core.alu_rsp.last;
    end
    control.flags_valid = u_core.flags_valid;

    // scalar register
    control.rand_ready = u_core.u_proto.scalar_rand_ready;
    control.blind_busy = u_core.u_proto.scalar_blind_busy;
    control.slots = u_core.u_proto.scalar_slots;
    control.scalar_parity_error = u_core.u_proto.scalar_parity_error;
  end

  assign control_o = control;

  logic unused_data;
  assign unused_data = ^{stage_rd_data, key_req.data};

endmodule
