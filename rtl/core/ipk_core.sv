// One scalar-multiplication core: job controller, sequencer, datapath and checks
module ipk_core
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type stage_wr_t = ipk_pkg::stage_wr_t,
    parameter type stage_rd_req_t = ipk_pkg::stage_rd_req_t,
    parameter type stage_rd_data_t = ipk_pkg::stage_rd_data_t,
    parameter type dispatch_t = ipk_pkg::dispatch_cmd_t,
    parameter type kill_t = ipk_pkg::dispatch_kill_t,
    parameter type done_t = ipk_pkg::core_done_t,
    parameter type key_req_t = ipk_pkg::key_req_t,
    parameter type key_rsp_t = ipk_pkg::key_rsp_t,
    parameter type rng_rsp_t = ipk_pkg::rng_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Staging and dispatch
    input  logic                 stage_wr_valid_i,
    output logic                 stage_wr_ready_o,
    input  stage_wr_t            stage_wr_i,
    input  logic                 stage_rd_valid_i,
    output logic                 stage_rd_ready_o,
    input  stage_rd_req_t        stage_rd_i,
    output logic                 stage_rd_data_valid_o,
    output stage_rd_data_t       stage_rd_data_o,
    output logic           [1:0] bank_free_o,
    input  logic                 dispatch_valid_i,
    output logic                 dispatch_ready_o,
    input  dispatch_t            dispatch_i,
    input  logic                 kill_valid_i,
    output logic                 kill_ready_o,
    input  kill_t                kill_i,
    output logic                 done_valid_o,
    input  logic                 done_ready_i,
    output done_t                done_o,
    input  logic                 release_valid_i,
    output logic                 release_ready_o,
    input  logic                 release_bank_i,
    output logic                 busy_o,

    // Key slots
    output logic     key_req_valid_o,
    input  logic     key_req_ready_i,
    output key_req_t key_req_o,
    input  logic     key_rsp_valid_i,
    input  key_rsp_t key_rsp_i,

    // Entropy
    input  logic     rng_valid_i,
    output logic     rng_ready_o,
    input  rng_rsp_t rng_i,
    input  logic     entropy_fail_i,

    // Multiplier activity
    output logic row_issue_o,
    output logic row_dummy_o
);

  // Set-up bus
  logic cfg_valid;
  cfg_wr_t cfg;
  logic mul_cfg_busy;
  logic alu_cfg_busy;
  curve_mode_t curve_mode;

  // Curve ROM
  curve_id_e rom_curve;
  curve_item_e rom_item;
  word_count_t rom_word;
  word_t rom_word_data;
  curve_mode_t rom_mode;
  word_t rom_header;
  logic rom_valid;

  // Sequencer calls
  logic call_valid;
  logic call_ready;
  seq_call_t call;
  logic seq_abort;
  logic job_secret;
  logic seq_busy;
  logic seq_done;
  logic seq_fault;
  scalar_req_t scalar_req;
  scalar_rsp_t scalar_rsp;
  logic host_rd_valid;
  rf_rd_req_t host_rd;
  chunk_t host_rd_data;
  logic host_wr_valid;
  rf_wr_t host_wr;

  // Register file
  logic rf_rd_valid[2];
  rf_rd_req_t rf_rd[2];
  chunk_t rf_rd_data[2];
  logic rf_wr_valid[2];
  rf_wr_t rf_wr[2];

  // Units
  logic mul_req_valid;
  logic mul_req_ready;
  mul_req_t mul_req;
  logic mul_rsp_valid;
  mul_rsp_t mul_rsp;
  logic mul_secret;
  logic alu_req_valid;
  logic alu_req_ready;
  alu_req_t alu_req;
  logic alu_rsp_valid;
  alu_rsp_t alu_rsp;
  logic flags_valid;
  alu_flags_t flags;

  // Checks and zeroize
  logic chk_clear;
  logic check_valid;
  check_req_t check;
  logic check_close;
  logic fail_valid;
  status_e fail_status;
  logic proto_parity_error;
  logic chk_error;
  status_e chk_status;
  logic zeroize;
  logic mul_zeroize;

  ipk_proto #(
      .Cfg            (Cfg),
      .stage_wr_t     (stage_wr_t),
      .stage_rd_req_t (stage_rd_req_t),
      .stage_rd_data_t(stage_rd_data_t),
      .dispatch_t     (dispatch_t),
      .kill_t         (kill_t),
      .done_t         (done_t),
      .key_req_t      (key_req_t),
      .key_rsp_t      (key_rsp_t),
      .rng_rsp_t      (rng_rsp_t)
  ) u_proto (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .stage_wr_valid_i     (stage_wr_valid_i),
      .stage_wr_ready_o     (stage_wr_ready_o),
      .stage_wr_i           (stage_wr_i),
      .stage_rd_valid_i     (stage_rd_valid_i),
      .stage_rd_ready_o     (stage_rd_ready_o),
      .stage_rd_i           (stage_rd_i),
      .stage_rd_data_valid_o(stage_rd_data_valid_o),
      .stage_rd_data_o      (stage_rd_data_o),
      .bank_free_o          (bank_free_o),
      .dispatch_valid_i     (dispatch_valid_i),
      .dispatch_ready_o     (dispatch_ready_o),
      .dispatch_i           (dispatch_i),
      .kill_valid_i         (kill_valid_i),
      .kill_ready_o         (kill_ready_o),
      .kill_i               (kill_i),
      .done_valid_o         (done_valid_o),
      .done_ready_i         (done_ready_i),
      .done_o               (done_o),
      .release_valid_i      (release_valid_i),
      .release_ready_o      (release_ready_o),
      .release_bank_i       (release_bank_i),
      .busy_o               (busy_o),
      .key_req_valid_o      (key_req_valid_o),
      .key_req_ready_i      (key_req_ready_i),
      .key_req_o            (key_req_o),
      .key_rsp_valid_i      (key_rsp_valid_i),
      .key_rsp_i            (key_rsp_i),
      .rng_valid_i          (rng_valid_i),
      .rng_ready_o          (rng_ready_o),
      .rng_i                (rng_i),
      .entropy_fail_i       (entropy_fail_i),
      .rom_curve_o          (rom_curve),
      .rom_item_o           (rom_item),
      .rom_word_o           (rom_word),
      .rom_word_i           (rom_word_data),
      .rom_mode_i           (rom_mode),
      .rom_header_i         (rom_header),
      .rom_valid_i          (rom_valid),
      .cfg_valid_o          (cfg_valid),
      .cfg_o                (cfg),
      .mul_cfg_busy_i       (mul_cfg_busy),
      .alu_cfg_busy_i       (alu_cfg_busy),
      .call_valid_o         (call_valid),
      .call_ready_i         (call_ready),
      .call_o               (call),
      .seq_abort_o          (seq_abort),
      .job_secret_o         (job_secret),
      .seq_busy_i           (seq_busy),
      .seq_done_i           (seq_done),
      .mul_req_valid_i      (mul_req_valid),
      .alu_req_valid_i      (alu_req_valid),
      .scalar_req_i         (scalar_req),
      .scalar_rsp_o         (scalar_rsp),
      .host_rd_valid_o      (host_rd_valid),
      .host_rd_o            (host_rd),
      .host_rd_data_i       (host_rd_data),
      .host_wr_valid_o      (host_wr_valid),
      .host_wr_o            (host_wr),
      .chk_clear_o          (chk_clear),
      .check_valid_o        (check_valid),
      .check_o              (check),
      .check_close_o        (check_close),
      .fail_valid_o         (fail_valid),
      .fail_status_o        (fail_status),
      .parity_error_o       (proto_parity_error),
      .chk_error_i          (chk_error),
      .chk_status_i         (chk_status),
      .zeroize_o            (zeroize),
      .mul_zeroize_o        (mul_zeroize)
  );

  ipk_curve_rom u_curve_rom (
      .curve_i (rom_curve),
      .item_i  (rom_item),
      .word_i  (rom_word),
      .word_o  (rom_word_data),
      .mode_o  (rom_mode),
      .header_o(rom_header),
      .valid_o (rom_valid)
  );

  ipk_seq #(
      .Cfg(Cfg)
  ) u_seq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .call_valid_i   (call_valid),
      .call_ready_o   (call_ready),
      .call_i         (call),
      .curve_mode_i   (curve_mode),
      .job_secret_i   (job_secret),
      .abort_i        (seq_abort),
      .busy_o         (seq_busy),
      .done_o         (seq_done),
      .fault_o        (seq_fault),
      .scalar_req_o   (scalar_req),
      .scalar_rsp_i   (scalar_rsp),
      .host_rd_valid_i(host_rd_valid),
      .host_rd_i      (host_rd),
      .host_rd_data_o (host_rd_data),
      .host_wr_valid_i(host_wr_valid),
      .host_wr_i      (host_wr),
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
      .zeroize_i (zeroize),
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
      .cfg_valid_i(cfg_valid),
      .cfg_i      (cfg),
      .cfg_busy_o (mul_cfg_busy),
      .req_valid_i(mul_req_valid),
      .req_ready_o(mul_req_ready),
      .req_i      (mul_req),
      .rsp_valid_o(mul_rsp_valid),
      .rsp_o      (mul_rsp),
      .secret_i   (mul_secret),
      .zeroize_i  (mul_zeroize),
      .row_issue_o(row_issue_o),
      .row_dummy_o(row_dummy_o)
  );

  ipk_alu #(
      .Cfg(Cfg)
  ) u_alu (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid),
      .cfg_i        (cfg),
      .cfg_busy_o   (alu_cfg_busy),
      .req_valid_i  (alu_req_valid),
      .req_ready_o  (alu_req_ready),
      .req_i        (alu_req),
      .rsp_valid_o  (alu_rsp_valid),
      .rsp_o        (alu_rsp),
      .flags_valid_o(flags_valid),
      .flags_o      (flags),
      .zeroize_i    (zeroize)
  );

  ipk_chk u_chk (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .cfg_valid_i         (cfg_valid),
      .cfg_i               (cfg),
      .curve_mode_o        (curve_mode),
      .clear_i             (chk_clear),
      .check_valid_i       (check_valid),
      .check_i             (check),
      .close_i             (check_close),
      .fail_valid_i        (fail_valid),
      .fail_status_i       (fail_status),
      .flags_valid_i       (flags_valid),
      .flags_i             (flags),
      .seq_fault_i         (seq_fault),
      .proto_parity_error_i(proto_parity_error),
      .error_o             (chk_error),
      .status_o            (chk_status)
  );

endmodule
