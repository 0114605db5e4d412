// Two core copies under the same public inputs, each with its own secrets. The control
// trace of copy a must equal that of copy b in every cycle after reset.
module ipk_keyind_miter
  import ipk_pkg::*;
  import ipk_keyind_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Public
    input logic                       cfg_valid_i,
    input cfg_wr_t                    cfg_i,
    input logic                       call_valid_i,
    input seq_call_t                  call_i,
    input logic                       seq_abort_i,
    input logic                       host_rd_valid_i,
    input rf_rd_req_t                 host_rd_i,
    input logic                       host_wr_valid_i,
    input rf_wr_t                     host_wr_i,
    input logic                       chk_clear_i,
    input logic                       check_valid_i,
    input check_req_t                 check_i,
    input logic                       check_close_i,
    input logic                       fail_valid_i,
    input status_e                    fail_status_i,
    input logic                       proto_parity_error_i,
    input logic                       zeroize_i,
    input logic                       mul_zeroize_i,
    input logic                       scalar_clear_i,
    input logic                       load_valid_i,
    input logic                       load_public_i,
    input logic                       load_bank_i,
    input logic                       load_cofactor_i,
    input logic [ScalarChunkBits-1:0] load_chunk_i,
    input chunk_t                     load_public_data_i,
    input logic                       blind_start_i,
    input logic                       rand_valid_i,

    // Secret, one set a copy
    input chunk_t   host_data_a_i,
    input chunk_t   host_data_b_i,
    input chunk_t   load_data_a_i,
    input chunk_t   load_data_b_i,
    input chunk_t   load_mask_a_i,
    input chunk_t   load_mask_b_i,
    input rng_rsp_t rand_a_i,
    input rng_rsp_t rand_b_i,

    output control_t control_a_o,
    output control_t control_b_o
);

  control_t control[2];
  rf_wr_t host_wr_a;
  rf_wr_t host_wr_b;
  chunk_t load_data_a;
  chunk_t load_data_b;

  // Own register write data in each copy
  always_comb begin
    host_wr_a = host_wr_i;
    host_wr_a.data = host_data_a_i;
    host_wr_b = host_wr_i;
    host_wr_b.data = host_data_b_i;
  end

  // A public chunk (cofactor or verification scalar) is the same in both copies
  assign load_data_a = load_public_i ? load_public_data_i : load_data_a_i;
  assign load_data_b = load_public_i ? load_public_data_i : load_data_b_i;

  for (genvar c = 0; c < 2; c++) begin : g_copy
    ipk_keyind_core u_core (
        .clk_i               (clk_i),
        .rst_ni              (rst_ni),
        .cfg_valid_i         (cfg_valid_i),
        .cfg_i               (cfg_i),
        .call_valid_i        (call_valid_i),
        .call_i              (call_i),
        .seq_abort_i         (seq_abort_i),
        .host_rd_valid_i     (host_rd_valid_i),
        .host_rd_i           (host_rd_i),
        .host_wr_valid_i     (host_wr_valid_i),
        .host_wr_i           (c == 0 ? host_wr_a : host_wr_b),
        .chk_clear_i         (chk_clear_i),
        .check_valid_i       (check_valid_i),
        .check_i             (check_i),
        .check_close_i       (check_close_i),
        .fail_valid_i        (fail_valid_i),
        .fail_status_i       (fail_status_i),
        .proto_parity_error_i(proto_parity_error_i),
        .zeroize_i           (zeroize_i),
        .mul_zeroize_i       (mul_zeroize_i),
        .scalar_clear_i      (scalar_clear_i),
        .load_valid_i        (load_valid_i),
        .load_public_i       (load_public_i),
        .load_bank_i         (load_bank_i),
        .load_cofactor_i     (load_cofactor_i),
        .load_chunk_i        (load_chunk_i),
        .load_data_i         (c == 0 ? load_data_a : load_data_b),
        .load_mask_i         (c == 0 ? load_mask_a_i : load_mask_b_i),
        .blind_start_i       (blind_start_i),
        .rand_valid_i        (rand_valid_i),
        .rand_i              (c == 0 ? rand_a_i : rand_b_i),
        .control_o           (control[c]),
        .chk_error_o         (),
        .chk_status_o        ()
    );
  end

  assign control_a_o = control[0];
  assign control_b_o = control[1];

`ifdef FORMAL
  // Environment of a secret job at two-word fields
  logic reset_done_q = 1'b0;
  logic mode_write;
  curve_mode_t mode_written;

  assign mode_write = cfg_valid_i && cfg_i.sel == CfgMode;
  assign mode_written = curve_mode_t'(cfg_i.data[$bits(curve_mode_t)-1:0]);

  always_ff @(posedge clk_i) begin
    reset_done_q <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == reset_done_q);
    assume (!mode_write || (mode_written.words_p == 4'd2 && mode_written.words_n == 4'd2));
    assume (!call_valid_i || call_i.secret);
  end

  // Reach: masked selects of the binary ladder going to the ALU. A slot has two selects, so
  // the third comes after a whole slot.
  localparam int unsigned SelectCountBits = 3;

  seq_routine_e routine_q;
  logic [SelectCountBits-1:0] selects_q;
  logic select_issued;

  assign select_issued = control_a_o.running && control_a_o.alu_req_valid
      && control_a_o.alu_req_ready && control_a_o.alu_op == AluSelect;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      routine_q <= seq_routine_e'('0);
      selects_q <= '0;
    end else if (call_valid_i && control_a_o.call_ready) begin
      routine_q <= call_i.routine;
      selects_q <= '0;
    end else if (select_issued && selects_q != '1) begin
      selects_q <= selects_q + 1'b1;
    end
  end

  cover property (@(posedge clk_i) rst_ni && routine_q == RtLadderBinary && selects_q == 3'd1);
  cover property (@(posedge clk_i) rst_ni && routine_q == RtLadderBinary && selects_q == 3'd3);
`endif

  // Key independence
  assert property (@(posedge clk_i) !rst_ni || control_a_o == control_b_o);

endmodule
