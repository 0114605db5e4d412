// One copy of a core for the key-independence miter: ipk_core without the job controller
// and curve ROM, whose outputs become ports. control_o gathers every control, address,
// write-enable and select signal of the copy, and leaves out data and share bits. A
// payload field counts only while its valid is high, because no unit reads it otherwise.
module ipk_keyind_core
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // Set-up, calls and checks from the job controller
    input  logic        cfg_valid_i,
    input  cfg_wr_t     cfg_i,
    input  logic        call_valid_i,
    input  seq_call_t   call_i,
    input  logic        seq_abort_i,
    input  logic        host_rd_valid_i,
    input  rf_rd_req_t  host_rd_i,
    input  logic        host_wr_valid_i,
    input  rf_wr_t      host_wr_i,
    input  logic        chk_clear_i,
    input  logic        check_valid_i,
    input  check_req_t  check_i,
    input  logic        check_close_i,
    input  logic        fail_valid_i,
    input  status_e     fail_status_i,
    input  logic        proto_parity_error_i,
    input  logic        zeroize_i,
    input  logic        mul_zeroize_i,

    // Scalar register
    input logic                       scalar_clear_i,
    input logic                       load_valid_i,
    input logic                       load_public_i,
    input logic                       load_bank_i,
    input logic                       load_cofactor_i,
    input logic [ScalarChunkBits-1:0] load_chunk_i,
    input chunk_t                     load_data_i,
    input chunk_t                     load_mask_i,
    input logic                       blind_start_i,
    input logic                       rand_valid_i,
    input rng_rsp_t                   rand_i,

    output ipk_keyind_pkg::control_t control_o,
    output logic                   chk_error_o,
    output status_e                chk_status_o
);

  // Sequencer
  logic call_ready;
  logic seq_busy;
  logic seq_done;
  logic seq_fault;
  scalar_req_t scalar_req;
  scalar_rsp_t scalar_rsp;
  chunk_t host_rd_data;
  curve_mode_t curve_mode;

  // Register file
  logic rf_rd_valid[2];
  rf_rd_req_t rf_rd[2];
  chunk_t rf_rd_data[2];
  logic rf_wr_valid[2];
  rf_wr_t rf_wr[2];

  // Units
  logic mul_cfg_busy;
  logic alu_cfg_busy;
  logic mul_req_valid;
  logic mul_req_ready;
  mul_req_t mul_req;
  logic mul_rsp_valid;
  mul_rsp_t mul_rsp;
  logic mul_secret;
  logic row_issue;
  logic row_dummy;
  logic alu_req_valid;
  logic alu_req_ready;
  alu_req_t alu_req;
  logic alu_rsp_valid;
  alu_rsp_t alu_rsp;
  logic flags_valid;
  alu_flags_t flags;

  // Scalar register
  logic rand_ready;
  logic blind_busy;
  loop_count_t slots;
  logic scalar_parity_error;

  ipk_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .call_valid_i   (call_valid_i),
      .call_ready_o   (call_ready),
      .call_i         (call_i),
      .curve_mode_i   (curve_mode),
      .abort_i        (seq_abort_i),
      .busy_o         (seq_busy),
      .done_o         (seq_done),
      .fault_o        (seq_fault),
      .scalar_req_o   (scalar_req),
      .scalar_rsp_i   (scalar_rsp),
      .host_rd_valid_i(host_rd_valid_i),
      .host_rd_i      (host_rd_i),
      .host_rd_data_o (host_rd_data),
      .host_wr_valid_i(host_wr_valid_i),
      .host_wr_i      (host_wr_i),
      .rf_rd0_valid_o (rf_rd_valid[0]),
      .rf_rd0_o       (rf_rd[0]),
      .rf_rd0_data_i  (rf_rd_data[0]),
      .rf_rd1_valid_o (rf_rd_valid[1]),
      .rf_rd1_o       (rf_rd[1]),
      .rf_rd1_data_i  (rf_rd_data[1]),
      .rf_wr0_valid_o (rf_wr_valid[0]),
      .rf_wr0_o       (rf_wr[0]),
      .rf_wr1_valid_o (rf_wr_valid[1]),
      .rf_wr1_o       (rf_wr[1]),
      .mul_req_valid_o(mul_req_valid),
      .mul_req_ready_i(mul_req_ready),
      .mul_req_o      (mul_req),
      .mul_rsp_valid_i(mul_rsp_valid),
      .mul_rsp_i      (mul_rsp),
      .mul_secret_o   (mul_secret),
      .alu_req_valid_o(alu_req_valid),
      .alu_req_ready_i(alu_req_ready),
      .alu_req_o      (alu_req),
      .alu_rsp_valid_i(alu_rsp_valid),
      .alu_rsp_i      (alu_rsp)
  );

  ipk_rf #(
      .Cfg(Cfg)
  ) u_rf (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .zeroize_i (zeroize_i),
      .rd_valid_i(rf_rd_valid),
      .rd_req_i  (rf_rd),
      .rd_data_o (rf_rd_data),
      .wr_valid_i(rf_wr_valid),
      .wr_i      (rf_wr)
  );

  ipk_mul #(
      .Cfg(Cfg)
  ) u_mul (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_valid_i(cfg_valid_i),
      .cfg_i      (cfg_i),
      .cfg_busy_o (mul_cfg_busy),
      .req_valid_i(mul_req_valid),
      .req_ready_o(mul_req_ready),
      .req_i      (mul_req),
      .rsp_valid_o(mul_rsp_valid),
      .rsp_o      (mul_rsp),
      .secret_i   (mul_secret),
      .zeroize_i  (mul_zeroize_i),
      .row_issue_o(row_issue),
      .row_dummy_o(row_dummy)
  );

  ipk_alu #(
      .Cfg(Cfg)
  ) u_alu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid_i),
      .cfg_i        (cfg_i),
      .cfg_busy_o   (alu_cfg_busy),
      .req_valid_i  (alu_req_valid),
      .req_ready_o  (alu_req_ready),
      .req_i        (alu_req),
      .rsp_valid_o  (alu_rsp_valid),
      .rsp_o        (alu_rsp),
      .flags_valid_o(flags_valid),
      .flags_o      (flags),
      .zeroize_i    (zeroize_i)
  );

  ipk_chk u_chk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_valid_i         (cfg_valid_i),
      .cfg_i               (cfg_i),
      .curve_mode_o        (curve_mode),
      .clear_i             (chk_clear_i),
      .check_valid_i       (check_valid_i),
      .check_i             (check_i),
      .close_i             (check_close_i),
      .fail_valid_i        (fail_valid_i),
      .fail_status_i       (fail_status_i),
      .flags_valid_i       (flags_valid),
      .flags_i             (flags),
      .seq_fault_i         (seq_fault),
      .proto_parity_error_i(proto_parity_error_i),
      .error_o             (chk_error_o),
      .status_o            (chk_status_o)
  );

  ipk_proto_scalar u_scalar (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (scalar_clear_i),
      .cfg_valid_i    (cfg_valid_i),
      .cfg_i          (cfg_i),
      .load_valid_i   (load_valid_i),
      .load_public_i  (load_public_i),
      .load_bank_i    (load_bank_i),
      .load_cofactor_i(load_cofactor_i),
      .load_chunk_i   (load_chunk_i),
      .load_data_i    (load_data_i),
      .load_mask_i    (load_mask_i),
      .blind_start_i  (blind_start_i),
      .rand_valid_i   (rand_valid_i),
      .rand_ready_o   (rand_ready),
      .rand_i         (rand_i),
      .blind_busy_o   (blind_busy),
      .slots_o        (slots),
      .parity_error_o (scalar_parity_error),
      .scalar_req_i   (scalar_req),
      .scalar_rsp_o   (scalar_rsp)
  );

  // Control trace
  ipk_keyind_pkg::control_t control;

  always_comb begin
    control = '0;

    // sequencer
    control.pc = u_seq.pc_q;
    control.running = u_seq.call_q.state;
    control.call_mode = u_seq.call_q.mode;
    for (int i = 0; i < ipk_keyind_pkg::Counters; i++) begin
      control.counters[i] = u_seq.counter_q[i];
    end
    control.stack_ptr = u_seq.stack_ptr_q;
    control.scoreboard = u_seq.busy_q;
    control.call_ready = call_ready;
    control.busy = seq_busy;
    control.done = seq_done;
    control.fault = seq_fault;
    control.scalar_req = scalar_req;
    control.curve_mode = curve_mode;

    // register file
    control.rd0_valid = rf_rd_valid[0];
    control.rd0 = rf_rd_valid[0] ? rf_rd[0] : '0;
    control.rd1_valid = rf_rd_valid[1];
    control.rd1 = rf_rd_valid[1] ? rf_rd[1] : '0;
    control.wr0_valid = rf_wr_valid[0];
    if (rf_wr_valid[0]) begin
      control.wr0_addr = rf_wr[0].addr;
      control.wr0_chunk = rf_wr[0].chunk;
      control.wr0_enable = rf_wr[0].word_enable;
    end
    control.wr1_valid = rf_wr_valid[1];
    if (rf_wr_valid[1]) begin
      control.wr1_addr = rf_wr[1].addr;
      control.wr1_chunk = rf_wr[1].chunk;
      control.wr1_enable = rf_wr[1].word_enable;
    end

    // multiplier
    control.mul_cfg_busy = mul_cfg_busy;
    control.mul_req_valid = mul_req_valid;
    control.mul_req_ready = mul_req_ready;
    if (mul_req_valid) begin
      control.mul_lead = mul_req.lead;
      control.mul_mod_sel = mul_req.mod_sel;
      control.mul_plain = mul_req.plain;
      control.mul_dst = mul_req.dst;
      control.mul_chunk = mul_req.chunk;
      control.mul_last = mul_req.last;
    end
    control.mul_rsp_valid = mul_rsp_valid;
    if (mul_rsp_valid) begin
      control.mul_rsp_dst = mul_rsp.dst;
      control.mul_rsp_chunk = mul_rsp.chunk;
      control.mul_rsp_last = mul_rsp.last;
    end
    control.mul_secret = mul_secret;
    control.row_issue = row_issue;
    control.row_dummy = row_dummy;

    // ALU
    control.alu_cfg_busy = alu_cfg_busy;
    control.alu_req_valid = alu_req_valid;
    control.alu_req_ready = alu_req_ready;
    if (alu_req_valid) begin
      control.alu_op = alu_req.op;
      control.alu_mod_sel = alu_req.mod_sel;
      control.alu_dst = alu_req.dst;
      control.alu_dst2 = alu_req.dst2;
      control.alu_chunk = alu_req.chunk;
      control.alu_last = alu_req.last;
    end
    control.alu_rsp_valid = alu_rsp_valid;
    if (alu_rsp_valid) begin
      control.alu_rsp_dst = alu_rsp.dst;
      control.alu_rsp_chunk = alu_rsp.chunk;
      control.alu_rsp_last = alu_rsp.last;
    end
    control.flags_valid = flags_valid;

    // scalar register
    control.rand_ready = rand_ready;
    control.blind_busy = blind_busy;
    control.slots = slots;
    control.scalar_parity_error = scalar_parity_error;
  end

  assign control_o = control;

  logic unused_data;
  assign unused_data = ^{host_rd_data, flags};

endmodule
