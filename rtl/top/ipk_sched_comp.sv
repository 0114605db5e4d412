// Completion writer: result block, completion record, ring pointer, one job at a time.
// A finished job's result is read out of its staging bank and written through the bus
// manager, and only after the last write response do we write the 16-byte record and
// report it to the ring state. A job that was discarded by a ring reset or ring error is
// retired without a record, and a record whose write fails puts its ring in error.
module ipk_sched_comp
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type ring_cfg_t = ipk_pkg::ring_cfg_t,
    parameter type cmd_t = dma_cmd_t,
    parameter type wr_data_t = dma_wr_data_t,
    parameter type wr_rsp_t = dma_wr_rsp_t,
    parameter type stage_rd_req_t = ipk_pkg::stage_rd_req_t,
    parameter type stage_rd_data_t = ipk_pkg::stage_rd_data_t,
    parameter type job_t = sched_job_t,
    parameter type err_capture_t = ipk_pkg::err_capture_t,
    localparam int unsigned NumEntries = 2 * Cfg.num_cores,
    localparam int unsigned EntryBits = $clog2(NumEntries),
    localparam int unsigned CoreBits = (Cfg.num_cores > 1) ? $clog2(Cfg.num_cores) : 1
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // Finished jobs
    input  logic           [   NumEntries-1:0] entry_done_i,
    input  job_t           [   NumEntries-1:0] entry_job_i,
    input  result_words_t  [   NumEntries-1:0] entry_result_words_i,
    input  logic           [   NumEntries-1:0] entry_discard_i,
    output logic                               take_o,
    output logic           [    EntryBits-1:0] take_entry_o,
    input  logic                               early_valid_i,
    output logic                               early_ready_o,
    input  job_t                               early_job_i,
    input  logic                               early_discard_i,
    // Ring state
    input  ring_cfg_t      [Cfg.num_rings-1:0] ring_cfg_i,
    input  ring_index_t    [Cfg.num_rings-1:0] cq_tail_i,
    input  logic           [Cfg.num_rings-1:0] phase_i,
    input  logic           [Cfg.num_rings-1:0] ring_discard_i,
    output logic                               retire_o,
    output ring_id_t                           retire_ring_o,
    output logic                               retire_entry_valid_o,
    output logic           [    EntryBits-1:0] retire_entry_o,
    output logic                               record_done_o,
    output logic                               ring_error_o,
    output ring_id_t                           ring_o,
    output logic                               busy_o,
    output logic                               write_pending_o,
    output logic                               err_valid_o,
    output err_capture_t                       err_o,
    // Bank read-out and release
    output logic                               stage_rd_valid_o,
    input  logic                               stage_rd_ready_i,
    output logic           [     CoreBits-1:0] core_o,
    output stage_rd_req_t                      stage_rd_o,
    input  logic                               stage_rd_data_valid_i,
    input  stage_rd_data_t                     stage_rd_data_i,
    output logic                               release_valid_o,
    input  logic                               release_ready_i,
    output logic                               release_bank_o,
    output logic                               wipe_valid_o,
    input  logic                               wipe_ready_i,
    output key_slot_t                          wipe_slot_o,
    // Bus manager writes
    output logic                               wr_cmd_valid_o,
    input  logic                               wr_cmd_ready_i,
    output cmd_t                               wr_cmd_o,
    output logic                               wr_data_valid_o,
    input  logic                               wr_data_ready_i,
    output wr_data_t                           wr_data_o,
    input  logic                               wr_rsp_valid_i,
    output logic                               wr_rsp_ready_o,
    input  wr_rsp_t                            wr_rsp_i
);

  localparam int unsigned BufferDepth = 4;
  localparam int unsigned RecordWords = 2;

  typedef enum logic [3:0] {
    CmIdle,
    CmResultCmd,
    CmResultData,
    CmResultRsp,
    CmRelease,
    CmWipe,
    CmRecordCmd,
    CmRecordData,
    CmRecordRsp,
    CmRetire
  } state_e;

  typedef logic [DmaWordsBits-1:0] dma_words_t;

  state_e state_q;
  job_t job_q;
  logic from_entry_q;
  logic [EntryBits-1:0] entry_q;
  logic discard_q;
  result_words_t words_q;
  result_words_t read_count_q;
  result_words_t write_count_q;
  logic read_pending_q;
  logic record_word_q;

  // Any finished entry, completion order across cores is free
  logic entry_found;
  logic [EntryBits-1:0] entry_pick;

  always_comb begin
    entry_found = 1'b0;
    entry_pick  = '0;
    for (int entry = NumEntries - 1; entry >= 0; entry--) begin
      if (entry_done_i[entry]) begin
        entry_found = 1'b1;
        entry_pick  = EntryBits'(entry);
      end
    end
  end

  assign early_ready_o = state_q == CmIdle && early_valid_i;
  assign take_o = state_q == CmIdle && !early_valid_i && entry_found;
  assign take_entry_o = entry_pick;

  // Result read-out through a small buffer, since read data has no ready
  logic buffer_push_ready;
  logic buffer_valid;
  word_t buffer_data;
  logic [$clog2(BufferDepth+1)-1:0] buffer_count;
  logic read_issue;
  logic write_beat;

  ipk_fifo #(
      .entry_t(word_t),
      .Depth  (BufferDepth)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (state_q == CmIdle),
      .push_valid_i(stage_rd_data_valid_i && state_q == CmResultData),
      .push_ready_o(buffer_push_ready),
      .push_data_i (stage_rd_data_i.data),
      .pop_valid_o (buffer_valid),
      .pop_ready_i (wr_data_ready_i && state_q == CmResultData),
      .pop_data_o  (buffer_data),
      .count_o     (buffer_count)
  );

  assign stage_rd_valid_o = state_q == CmResultData && read_count_q != words_q &&
      (32'(buffer_count) + 32'(read_pending_q)) < BufferDepth - 1;
  assign read_issue = stage_rd_valid_o && stage_rd_ready_i;
  assign core_o = CoreBits'(entry_q >> 1);
  assign stage_rd_o = '{bank: entry_q[0], addr: StageResultAddr + stage_addr_t'(read_count_q)};
  assign release_valid_o = state_q == CmRelease;

  // A writer that reserved its slot and then fails or is discarded leaves the slot empty
  logic need_wipe;

  assign need_wipe = job_q.writer && job_q.reserved &&
      (job_q.status != StatusOk || discard_q || ring_discard_i[job_q.ring]);
  assign wipe_valid_o = state_q == CmWipe;
  assign wipe_slot_o = job_q.slot;
  assign release_bank_o = entry_q[0];

  // Completion record
  word_t record_word;
  axi_addr_t record_addr;

  assign record_addr = ring_cfg_i[job_q.ring].cq_base +
      axi_addr_t'({cq_tail_i[job_q.ring], 4'b0000});

  always_comb begin
    record_word = '0;
    if (!record_word_q) begin
      record_word[31:0] = job_q.tag;
      record_word[32+:RingIndexBits] = job_q.index;
      record_word[55:48] = job_q.status;
      record_word[63] = phase_i[job_q.ring];
    end else begin
      record_word[ResultWordBits-1:0] = words_q;
    end
  end

  always_comb begin
    wr_cmd_valid_o = 1'b0;
    wr_cmd_o = '0;
    wr_cmd_o.context_id = job_q.context_id;
    if (state_q == CmResultCmd) begin
      wr_cmd_valid_o = 1'b1;
      wr_cmd_o.addr  = job_q.result_addr;
      wr_cmd_o.words = dma_words_t'(words_q);
    end else if (state_q == CmRecordCmd) begin
      wr_cmd_valid_o = 1'b1;
      wr_cmd_o.addr  = record_addr;
      wr_cmd_o.words = dma_words_t'(RecordWords);
    end
  end

  always_comb begin
    wr_data_valid_o = 1'b0;
    wr_data_o = '0;
    if (state_q == CmResultData) begin
      wr_data_valid_o = buffer_valid;
      wr_data_o.data  = buffer_data;
      wr_data_o.last  = write_count_q + 1'b1 == words_q;
    end else if (state_q == CmRecordData) begin
      wr_data_valid_o = 1'b1;
      wr_data_o.data  = record_word;
      wr_data_o.last  = record_word_q;
    end
  end

  assign write_beat = wr_data_valid_o && wr_data_ready_i;
  assign wr_rsp_ready_o = state_q == CmResultRsp || state_q == CmRecordRsp;

  // Events
  logic job_error;

  assign job_error = job_q.status != StatusOk && job_q.status != StatusSigInvalid &&
      job_q.status != StatusAborted;

  assign retire_o = state_q == CmRetire;
  assign retire_ring_o = job_q.ring;
  assign retire_entry_valid_o = state_q == CmRetire && from_entry_q;
  assign retire_entry_o = entry_q;
  // A ring reset that meets a record already on the bus lets it finish and ignores it
  assign record_done_o = state_q == CmRecordRsp && wr_rsp_valid_i && !wr_rsp_i.error && !discard_q;
  assign ring_error_o = state_q == CmRecordRsp && wr_rsp_valid_i && wr_rsp_i.error && !discard_q;
  assign ring_o = job_q.ring;
  assign busy_o = state_q != CmIdle;

  // A result or record write is pending from its command until its last beat has been taken.
  // The bus manager takes no beat of a burst before the burst's address is on the bus, and the
  // register block holds the response of a ring reset while a write is pending. So no result or
  // record of a reset ring starts on the bus after that response.
  assign write_pending_o = state_q inside {CmResultCmd, CmResultData, CmRecordCmd, CmRecordData};

  always_comb begin
    err_valid_o = 1'b0;
    err_o = '0;
    err_o.ring = job_q.ring;
    err_o.index = job_q.index;
    if (ring_error_o) begin
      err_valid_o = 1'b1;
      err_o.status = wr_rsp_i.bounds ? StatusBounds : StatusBusError;
      err_o.ring_error = 1'b1;
      err_o.addr = wr_rsp_i.error_addr;
    end else if (record_done_o && job_error) begin
      err_valid_o  = 1'b1;
      err_o.status = job_q.status;
      err_o.addr   = job_q.err_addr;
    end
  end

  // A discard in the cycle of the take is not yet in the entry
  logic take_discard;

  assign take_discard = entry_discard_i[entry_pick] || ring_discard_i[entry_job_i[entry_pick].ring];

  // State machine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CmIdle;
      job_q <= '0;
      from_entry_q <= 1'b0;
      entry_q <= '0;
      discard_q <= 1'b0;
      words_q <= '0;
      read_count_q <= '0;
      write_count_q <= '0;
      read_pending_q <= 1'b0;
      record_word_q <= 1'b0;
    end else begin
      read_pending_q <= read_issue;
      if (state_q != CmIdle && ring_discard_i[job_q.ring]) begin
        discard_q <= 1'b1;
      end

      unique case (state_q)
        CmIdle: begin
          read_count_q  <= '0;
          write_count_q <= '0;
          record_word_q <= 1'b0;
          if (early_valid_i) begin
            job_q <= early_job_i;
            from_entry_q <= 1'b0;
            discard_q <= early_discard_i;
            words_q <= '0;
            state_q <= early_discard_i ? CmRetire : CmRecordCmd;
          end else if (entry_found) begin
            job_q <= entry_job_i[entry_pick];
            from_entry_q <= 1'b1;
            entry_q <= entry_pick;
            discard_q <= take_discard;
            if (entry_job_i[entry_pick].status == StatusOk && !take_discard) begin
              words_q <= entry_result_words_i[entry_pick];
              state_q <= entry_result_words_i[entry_pick] != '0 ? CmResultCmd : CmRelease;
            end else begin
              words_q <= '0;
              state_q <= CmRelease;
            end
          end
        end

        CmResultCmd: begin
          if (wr_cmd_ready_i) begin
            state_q <= CmResultData;
          end
        end

        CmResultData: begin
          if (read_issue) begin
            read_count_q <= read_count_q + 1'b1;
          end
          if (write_beat) begin
            write_count_q <= write_count_q + 1'b1;
            if (write_count_q + 1'b1 == words_q) begin
              state_q <= CmResultRsp;
            end
          end
        end

        // A result that failed to write leaves the area undefined and no word count
        CmResultRsp: begin
          if (wr_rsp_valid_i) begin
            state_q <= CmRelease;
            if (wr_rsp_i.error) begin
              job_q.status <= wr_rsp_i.bounds ? StatusBounds : StatusBusError;
              job_q.err_addr <= wr_rsp_i.error_addr;
              words_q <= '0;
            end
          end
        end

        CmRelease: begin
          if (release_ready_i) begin
            if (need_wipe) begin
              state_q <= CmWipe;
            end else begin
              state_q <= (discard_q || ring_discard_i[job_q.ring]) ? CmRetire : CmRecordCmd;
            end
          end
        end

        CmWipe: begin
          if (wipe_ready_i) begin
            state_q <= (discard_q || ring_discard_i[job_q.ring]) ? CmRetire : CmRecordCmd;
          end
        end

        CmRecordCmd: begin
          if (wr_cmd_ready_i) begin
            state_q <= CmRecordData;
          end
        end

        CmRecordData: begin
          if (write_beat) begin
            record_word_q <= 1'b1;
            if (record_word_q) begin
              state_q <= CmRecordRsp;
            end
          end
        end

        CmRecordRsp: begin
          if (wr_rsp_valid_i) begin
            state_q <= CmRetire;
          end
        end

        CmRetire: state_q <= CmIdle;

        default: state_q <= CmIdle;
      endcase
    end
  end

  logic unused_signals;

  assign unused_signals = ^{buffer_push_ready, wr_rsp_i.tag, job_q};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_rd_data_valid_i && state_q == CmResultData |->
                   buffer_push_ready)
  else $error("result buffer overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_cmd_valid_o && !wr_cmd_ready_i |=> wr_cmd_valid_o && $stable(
      wr_cmd_o
  ))
  else $error("write command changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ))
  else $error("write data changed while stalled");

  // A job discarded before its record command never starts one
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == CmRecordCmd && $past(
      state_q
  ) != CmRecordCmd |-> !discard_q)
  else $error("record command started for a discarded job");
`endif

endmodule
