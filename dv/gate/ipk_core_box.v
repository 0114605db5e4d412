// Core box of the top-level reset check: an idle core, every output held at 0
module ipk_core (
    input         clk_i,
    input         rst_ni,
    input         dispatch_valid_i,
    output        dispatch_ready_o,
    input         dispatch_i,
    output [ 1:0] bank_free_o,
    input         release_valid_i,
    output        release_ready_o,
    input         release_bank_i,
    input         kill_valid_i,
    output        kill_ready_o,
    input  [ 8:0] kill_i,
    input         stage_wr_valid_i,
    output        stage_wr_ready_o,
    input  [71:0] stage_wr_i,
    input         stage_rd_valid_i,
    output        stage_rd_ready_o,
    input  [ 7:0] stage_rd_i,
    output        stage_rd_data_valid_o,
    output [63:0] stage_rd_data_o,
    output        done_valid_o,
    input         done_ready_i,
    output [13:0] done_o,
    output        key_req_valid_o,
    input         key_req_ready_i,
    output [96:0] key_req_o,
    input         key_rsp_valid_i,
    input  [65:0] key_rsp_i,
    input         rng_valid_i,
    output        rng_ready_o,
    input  [63:0] rng_i,
    input         entropy_fail_i,
    output        busy_o,
    output        row_issue_o,
    output        row_dummy_o
);
  assign dispatch_ready_o = 1'b0;
  assign bank_free_o = 2'b00;
  assign release_ready_o = 1'b0;
  assign kill_ready_o = 1'b0;
  assign stage_wr_ready_o = 1'b0;
  assign stage_rd_ready_o = 1'b0;
  assign stage_rd_data_valid_o = 1'b0;
  assign stage_rd_data_o = 64'd0;
  assign done_valid_o = 1'b0;
  assign done_o = 14'd0;
  assign key_req_valid_o = 1'b0;
  assign key_req_o = 97'd0;
  assign rng_ready_o = 1'b0;
  assign busy_o = 1'b0;
  assign row_issue_o = 1'b0;
  assign row_dummy_o = 1'b0;
endmodule
