// Staging RAM of one core, two banks of one single-port macro.
// Each cycle the port serves the core's own access, else the clear of a released bank, else a
// scheduler read, else a scheduler write. A bank is free once it has been cleared, and it
// stays taken from its dispatch until its clear after release. Both banks are cleared after
// reset because the macro contents are not reset.
module ipk_proto_stage
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type stage_wr_t = ipk_pkg::stage_wr_t,
    parameter type stage_rd_req_t = ipk_pkg::stage_rd_req_t,
    parameter type stage_rd_data_t = ipk_pkg::stage_rd_data_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Scheduler side
    input  logic                 stage_wr_valid_i,
    output logic                 stage_wr_ready_o,
    input  stage_wr_t            stage_wr_i,
    input  logic                 stage_rd_valid_i,
    output logic                 stage_rd_ready_o,
    input  stage_rd_req_t        stage_rd_i,
    output logic                 stage_rd_data_valid_o,
    output stage_rd_data_t       stage_rd_data_o,
    output logic           [1:0] bank_free_o,

    // Bank events
    input logic dispatch_i,
    input logic dispatch_bank_i,
    input logic release_i,
    input logic release_bank_i,

    // Core access, always granted, read data one cycle later
    input  logic        core_valid_i,
    input  logic        core_write_i,
    input  logic        core_bank_i,
    input  stage_addr_t core_addr_i,
    input  word_t       core_wdata_i,
    output word_t       core_rdata_o,

    output logic parity_error_o
);

  localparam int unsigned RamAddrBits = $clog2(Cfg.staging_words);

  logic [1:0] free_q;
  logic [1:0] clear_q;
  logic clear_bank;
  logic clear_bank_q;
  stage_addr_t clear_addr_q;
  logic clear_grant;
  logic read_grant;
  logic write_grant;
  logic read_grant_q;

  logic ram_enable;
  logic ram_write;
  logic [RamAddrBits-1:0] ram_addr;
  word_t ram_wdata;
  word_t ram_rdata;

  // Port priority
  // A clear runs to the end of its bank before the other bank's clear starts
  assign clear_bank = (clear_addr_q == '0) ? !clear_q[0] : clear_bank_q;
  assign clear_grant = !core_valid_i && (clear_q != '0);
  assign read_grant = !core_valid_i && (clear_q == '0) && stage_rd_valid_i;
  assign write_grant = !core_valid_i && (clear_q == '0) && !stage_rd_valid_i && stage_wr_valid_i;

  assign stage_rd_ready_o = !core_valid_i && (clear_q == '0);
  assign stage_wr_ready_o = !core_valid_i && (clear_q == '0) && !stage_rd_valid_i;

  always_comb begin
    ram_enable = 1'b1;
    ram_write  = 1'b0;
    ram_addr   = '0;
    ram_wdata  = '0;
    if (core_valid_i) begin
      ram_write = core_write_i;
      ram_addr  = {core_bank_i, core_addr_i};
      ram_wdata = core_wdata_i;
    end else if (clear_grant) begin
      ram_write = 1'b1;
      ram_addr  = {clear_bank, clear_addr_q};
    end else if (read_grant) begin
      ram_addr = {stage_rd_i.bank, stage_rd_i.addr};
    end else if (write_grant) begin
      ram_write = 1'b1;
      ram_addr  = {stage_wr_i.bank, stage_wr_i.addr};
      ram_wdata = stage_wr_i.data;
    end else begin
      ram_enable = 1'b0;
    end
  end

  ipk_ram_1p #(
      .Depth(Cfg.staging_words),
      .Width(WordBits)
  ) u_ram (
      .clk_i   (clk_i),
      .enable_i(ram_enable),
      .write_i (ram_write),
      .addr_i  (ram_addr),
      .wdata_i (ram_wdata),
      .rdata_o (ram_rdata)
  );

  // Bank states, covered by one parity bit
  typedef struct packed {
    logic [1:0]  free;
    logic [1:0]  clear;
    stage_addr_t clear_addr;
    logic        clear_bank;
  } bank_state_t;

  bank_state_t bank_q, bank_d;
  logic bank_parity_q;

  always_comb begin
    bank_d = bank_q;
    if (clear_grant) begin
      bank_d.clear_addr = clear_addr_q + 1'b1;
      bank_d.clear_bank = clear_bank;
      if (clear_addr_q == '1) begin
        bank_d.clear[clear_bank] = 1'b0;
        bank_d.free[clear_bank]  = 1'b1;
      end
    end
    if (dispatch_i) begin
      bank_d.free[dispatch_bank_i] = 1'b0;
    end
    if (release_i) begin
      bank_d.clear[release_bank_i] = 1'b1;
      bank_d.free[release_bank_i]  = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_q <= '{free: '0, clear: '1, clear_addr: '0, clear_bank: 1'b0};
      bank_parity_q <= 1'b0;
      read_grant_q <= 1'b0;
    end else begin
      bank_q <= bank_d;
      bank_parity_q <= ^bank_d;
      read_grant_q <= read_grant;
    end
  end

  assign free_q = bank_q.free;
  assign clear_q = bank_q.clear;
  assign clear_addr_q = bank_q.clear_addr;
  assign clear_bank_q = bank_q.clear_bank;
  assign parity_error_o = (^bank_q != bank_parity_q);

  assign bank_free_o = free_q;
  assign stage_rd_data_valid_o = read_grant_q;
  assign stage_rd_data_o.data = ram_rdata;
  assign core_rdata_o = ram_rdata;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_wr_valid_i && stage_wr_ready_o
                   |-> !clear_q[stage_wr_i.bank])
  else $error("stage write to a bank being cleared");

  // A held-off write may be withdrawn only when ipk_sched aborts or discards its job while
  // staging it. Such a job is never dispatched, so we allow the withdrawal and then require
  // that its bank is neither written nor dispatched again until it is released.
  logic write_held_q;
  logic write_held_bank_q;
  logic [1:0] withdrawn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_held_q <= 1'b0;
      write_held_bank_q <= 1'b0;
      withdrawn_q <= '0;
    end else begin
      write_held_q <= stage_wr_valid_i && !stage_wr_ready_o;
      write_held_bank_q <= stage_wr_i.bank;
      if (release_i) begin
        withdrawn_q[release_bank_i] <= 1'b0;
      end
      if (write_held_q && !stage_wr_valid_i) begin
        withdrawn_q[write_held_bank_q] <= 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_wr_valid_i && !stage_wr_ready_o
                   |=> !stage_wr_valid_i || $stable(
      stage_wr_i
  ))
  else $error("stage write changed while held off");
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_wr_valid_i |->
                   !withdrawn_q[stage_wr_i.bank])
  else $error("stage write dropped while held off and its bank written again");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i |->
                   !withdrawn_q[dispatch_bank_i])
  else $error("stage write dropped while held off and its bank dispatched");
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_rd_valid_i && !stage_rd_ready_o
                   |=> stage_rd_valid_i && $stable(
      stage_rd_i
  ))
  else $error("stage read dropped while held off");
  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatch_i |-> !clear_q[dispatch_bank_i])
  else $error("dispatch of a bank being cleared");
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> !clear_q[release_bank_i])
  else $error("release of a bank already being cleared");
`endif

endmodule
