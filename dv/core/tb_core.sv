// Core testbench top: flat ports around ipk_core for the C++ harness
module tb_core
  import ipk_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        stage_wr_valid_i,
    output logic        stage_wr_ready_o,
    input  logic        stage_wr_bank_i,
    input  logic [ 6:0] stage_wr_addr_i,
    input  logic [63:0] stage_wr_data_i,
    input  logic        stage_rd_valid_i,
    output logic        stage_rd_ready_o,
    input  logic        stage_rd_bank_i,
    input  logic [ 6:0] stage_rd_addr_i,
    output logic        stage_rd_data_valid_o,
    output logic [63:0] stage_rd_data_o,
    output logic [ 1:0] bank_free_o,
    input  logic        dispatch_valid_i,
    output logic        dispatch_ready_o,
    input  logic        dispatch_bank_i,
    input  logic        kill_valid_i,
    output logic        kill_ready_o,
    input  logic        kill_bank_i,
    input  logic [ 7:0] kill_status_i,
    output logic        done_valid_o,
    input  logic        done_ready_i,
    output logic        done_bank_o,
    output logic [ 7:0] done_status_o,
    output logic [ 4:0] done_words_o,
    input  logic        release_valid_i,
    output logic        release_ready_o,
    input  logic        release_bank_i,
    output logic        busy_o,
    output logic        row_issue_o,
    output logic        row_dummy_o,
    output logic        key_req_valid_o,
    input  logic        key_req_ready_i,
    output logic [ 1:0] key_req_op_o,
    output logic [ 4:0] key_req_slot_o,
    output logic [ 3:0] key_req_word_o,
    output logic [ 3:0] key_req_context_o,
    output logic [ 7:0] key_req_curve_o,
    output logic [ 1:0] key_req_usage_o,
    output logic [ 7:0] key_req_generation_o,
    output logic [63:0] key_req_data_o,
    input  logic        key_rsp_valid_i,
    input  logic        key_rsp_denied_i,
    input  logic        key_rsp_stale_i,
    input  logic [63:0] key_rsp_data_i,
    input  logic        rng_valid_i,
    output logic        rng_ready_o,
    input  logic [63:0] rng_data_i,
    input  logic        entropy_fail_i
);

  stage_wr_t stage_wr;
  stage_rd_req_t stage_rd;
  stage_rd_data_t stage_rd_data;
  dispatch_cmd_t dispatch;
  dispatch_kill_t kill;
  core_done_t done;
  key_req_t key_req;
  key_rsp_t key_rsp;
  rng_rsp_t rng;

  assign key_req_op_o = key_req.op;
  assign key_req_slot_o = key_req.slot;
  assign key_req_word_o = key_req.word;
  assign key_req_context_o = key_req.context_id;
  assign key_req_curve_o = key_req.curve;
  assign key_req_usage_o = key_req.usage;
  assign key_req_generation_o = key_req.generation;
  assign key_req_data_o = key_req.data;
  assign key_rsp.data = key_rsp_data_i;
  assign key_rsp.denied = key_rsp_denied_i;
  assign key_rsp.stale = key_rsp_stale_i;
  assign rng.data = rng_data_i;

  assign stage_wr.bank = stage_wr_bank_i;
  assign stage_wr.addr = stage_wr_addr_i;
  assign stage_wr.data = stage_wr_data_i;
  assign stage_rd.bank = stage_rd_bank_i;
  assign stage_rd.addr = stage_rd_addr_i;
  assign stage_rd_data_o = stage_rd_data.data;
  assign dispatch.bank = dispatch_bank_i;
  assign kill.bank = kill_bank_i;
  assign kill.status = status_e'(kill_status_i);
  assign done_bank_o = done.bank;
  assign done_status_o = done.status;
  assign done_words_o = done.result_words;

  ipk_core u_core (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .stage_wr_valid_i     (stage_wr_valid_i),
      .stage_wr_ready_o     (stage_wr_ready_o),
      .stage_wr_i           (stage_wr),
      .stage_rd_valid_i     (stage_rd_valid_i),
      .stage_rd_ready_o     (stage_rd_ready_o),
      .stage_rd_i           (stage_rd),
      .stage_rd_data_valid_o(stage_rd_data_valid_o),
      .stage_rd_data_o      (stage_rd_data),
      .bank_free_o          (bank_free_o),
      .dispatch_valid_i     (dispatch_valid_i),
      .dispatch_ready_o     (dispatch_ready_o),
      .dispatch_i           (dispatch),
      .kill_valid_i         (kill_valid_i),
      .kill_ready_o         (kill_ready_o),
      .kill_i               (kill),
      .done_valid_o         (done_valid_o),
      .done_ready_i         (done_ready_i),
      .done_o               (done),
      .release_valid_i      (release_valid_i),
      .release_ready_o      (release_ready_o),
      .release_bank_i       (release_bank_i),
      .busy_o               (busy_o),
      .key_req_valid_o      (key_req_valid_o),
      .key_req_ready_i      (key_req_ready_i),
      .key_req_o            (key_req),
      .key_rsp_valid_i      (key_rsp_valid_i),
      .key_rsp_i            (key_rsp),
      .rng_valid_i          (rng_valid_i),
      .rng_ready_o          (rng_ready_o),
      .rng_i                (rng),
      .entropy_fail_i       (entropy_fail_i),
      .row_issue_o          (row_issue_o),
      .row_dummy_o          (row_dummy_o)
  );

endmodule
