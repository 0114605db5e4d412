// Gate-level reset check of one core: every input is held at 0, and the control outputs are
// sampled on each clock edge after reset is released
`timescale 1ns / 10ps
module tb_core_reset_x;
  localparam integer ResetCycles = 8;
  localparam integer RunCycles = 1200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer cycle = 0;

  wire dispatch_ready_o, release_ready_o, kill_ready_o;
  wire stage_wr_ready_o, stage_rd_ready_o, stage_rd_data_valid_o;
  wire done_valid_o, key_req_valid_o, rng_ready_o, busy_o, row_issue_o, row_dummy_o;
  wire [ 1:0] bank_free_o;
  wire [63:0] stage_rd_data_o;
  wire [13:0] done_o;
  wire [96:0] key_req_o;

  ipk_core dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .dispatch_valid_i(1'b0),
      .dispatch_ready_o(dispatch_ready_o),
      .dispatch_i(1'b0),
      .bank_free_o(bank_free_o),
      .release_valid_i(1'b0),
      .release_ready_o(release_ready_o),
      .release_bank_i(1'b0),
      .kill_valid_i(1'b0),
      .kill_ready_o(kill_ready_o),
      .kill_i(9'd0),
      .stage_wr_valid_i(1'b0),
      .stage_wr_ready_o(stage_wr_ready_o),
      .stage_wr_i(72'd0),
      .stage_rd_valid_i(1'b0),
      .stage_rd_ready_o(stage_rd_ready_o),
      .stage_rd_i(8'd0),
      .stage_rd_data_valid_o(stage_rd_data_valid_o),
      .stage_rd_data_o(stage_rd_data_o),
      .done_valid_o(done_valid_o),
      .done_ready_i(1'b0),
      .done_o(done_o),
      .key_req_valid_o(key_req_valid_o),
      .key_req_ready_i(1'b0),
      .key_req_o(key_req_o),
      .key_rsp_valid_i(1'b0),
      .key_rsp_i(66'd0),
      .rng_valid_i(1'b0),
      .rng_ready_o(rng_ready_o),
      .rng_i(64'd0),
      .entropy_fail_i(1'b0),
      .busy_o(busy_o),
      .row_issue_o(row_issue_o),
      .row_dummy_o(row_dummy_o)
  );

  // Handshakes, bank state and activity, one bit each
  localparam integer Controls = 14;
  wire [Controls-1:0] control = {
    dispatch_ready_o,
    bank_free_o,
    release_ready_o,
    kill_ready_o,
    stage_wr_ready_o,
    stage_rd_ready_o,
    stage_rd_data_valid_o,
    done_valid_o,
    key_req_valid_o,
    rng_ready_o,
    busy_o,
    row_issue_o,
    row_dummy_o
  };
  reg [8*24-1:0] names[0:Controls-1];
  integer unknown[0:Controls-1];
  integer index;

  initial begin
    names[13] = "dispatch_ready_o";
    names[12] = "bank_free_o_1";
    names[11] = "bank_free_o_0";
    names[10] = "release_ready_o";
    names[9]  = "kill_ready_o";
    names[8]  = "stage_wr_ready_o";
    names[7]  = "stage_rd_ready_o";
    names[6]  = "stage_rd_data_valid_o";
    names[5]  = "done_valid_o";
    names[4]  = "key_req_valid_o";
    names[3]  = "rng_ready_o";
    names[2]  = "busy_o";
    names[1]  = "row_issue_o";
    names[0]  = "row_dummy_o";
    for (index = 0; index < Controls; index = index + 1) unknown[index] = 0;
  end

  always #6.25 clk = ~clk;

  // Sample just before each rising edge once reset is released
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle == ResetCycles) rst_n = 1'b1;
    if (cycle > ResetCycles) begin
      for (index = 0; index < Controls; index = index + 1) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) unknown[index] = unknown[index] + 1;
      end
    end
    if (cycle == ResetCycles + RunCycles) begin
      for (index = Controls - 1; index >= 0; index = index - 1) begin
        $display("control %0s value %b unknown_cycles %0d", names[index], control[index],
                 unknown[index]);
      end
      $display("cycles after reset %0d", RunCycles);
      $finish;
    end
  end
endmodule
