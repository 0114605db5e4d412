// Dispatcher of the scheduler: it scans the job table one entry a cycle, applies the key-slot
// rules to a staged job, reserves the slot of a writer, writes the size word into the bank and
// dispatches the job to its core. Jobs of one ring leave in ring order, and a job whose slot is
// pending or swept waits where it is. A writer also waits for the readers of its slot that are
// already dispatched, and from the cycle it is staged at the head of its ring no further reader
// of that slot is dispatched.
module ipk_sched_dispatch
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type stage_wr_t = ipk_pkg::stage_wr_t,
    parameter type dispatch_t = ipk_pkg::dispatch_cmd_t,
    parameter type key_meta_t = ipk_pkg::key_meta_t,
    parameter type key_reserve_t = ipk_pkg::key_reserve_t,
    parameter type job_t = sched_job_t,
    localparam int unsigned NumEntries = 2 * Cfg.num_cores,
    localparam int unsigned EntryBits = $clog2(NumEntries),
    localparam int unsigned CoreBits = (Cfg.num_cores > 1) ? $clog2(Cfg.num_cores) : 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Job table
    input  logic            [       NumEntries-1:0] entry_staged_i,
    input  logic            [       NumEntries-1:0] entry_dispatched_i,
    input  job_t            [       NumEntries-1:0] entry_job_i,
    input  logic            [       NumEntries-1:0] entry_discard_i,
    input  logic            [       NumEntries-1:0] entry_kill_i,
    input  logic            [       NumEntries-1:0] entry_zeroize_i,
    output logic            [        EntryBits-1:0] entry_o,
    output logic                                    hold_o,
    output logic                                    key_fail_o,
    output logic                                    finish_o,
    output logic                                    reserved_o,
    output logic                                    dispatched_o,
    // Front end stream into the banks
    input  logic                                    front_stage_valid_i,
    output logic                                    front_stage_ready_o,
    input  logic            [         CoreBits-1:0] front_stage_core_i,
    input  stage_wr_t                               front_stage_wr_i,
    // Slot wipes of the completion writer
    input  logic                                    wipe_valid_i,
    output logic                                    wipe_ready_o,
    input  key_slot_t                               wipe_slot_i,
    input  logic            [         CoreBits-1:0] wipe_core_i,
    // Cores
    output logic            [    Cfg.num_cores-1:0] stage_wr_valid_o,
    input  logic            [    Cfg.num_cores-1:0] stage_wr_ready_i,
    output stage_wr_t       [    Cfg.num_cores-1:0] stage_wr_o,
    output logic            [    Cfg.num_cores-1:0] dispatch_valid_o,
    input  logic            [    Cfg.num_cores-1:0] dispatch_ready_i,
    output dispatch_t       [    Cfg.num_cores-1:0] dispatch_o,
    // Key slots
    input  key_meta_t       [Cfg.num_key_slots-1:0] key_meta_i,
    input  logic                                    key_sweep_i,
    output logic                                    key_reserve_valid_o,
    input  logic                                    key_reserve_ready_i,
    output key_reserve_t                            key_reserve_o,
    input  logic                                    key_grant_valid_i,
    input  logic                                    key_grant_denied_i,
    input  key_generation_t                         key_grant_generation_i
);

  localparam int unsigned NumCores = Cfg.num_cores;

  typedef logic [EntryBits-1:0] entry_t;

  typedef enum logic [2:0] {
    DsScan,
    DsReserve,
    DsGrant,
    DsSize,
    DsDispatch
  } dispatch_state_e;

  dispatch_state_e ds_state_q;
  entry_t ds_entry_q;
  key_generation_t ds_generation_q;
  entry_t scan;
  job_t scan_job;
  key_meta_t scan_meta;
  logic scan_older_waiting;
  logic scan_reader_running;
  logic scan_staged;
  logic scan_key_wait;
  logic scan_key_fail;
  logic ds_hold;

  assign scan = ds_entry_q;
  assign scan_job = entry_job_i[scan];
  assign scan_meta = key_meta_i[scan_job.slot];
  assign scan_staged = entry_staged_i[scan] && !entry_discard_i[scan] && !entry_kill_i[scan];

  // Ring order. A job is at the head of its ring when no older job of the ring is staged.
  logic [NumEntries-1:0] older_waiting;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      older_waiting[entry] = 1'b0;
      for (int other = 0; other < NumEntries; other++) begin
        logic [JobSeqBits-1:0] distance;
        distance = entry_job_i[entry].seq - entry_job_i[other].seq;
        if (other != entry && entry_staged_i[other] &&
            entry_job_i[other].ring == entry_job_i[entry].ring) begin
          if (distance != '0 && !distance[JobSeqBits-1]) begin
            older_waiting[entry] = 1'b1;
          end
        end
      end
    end
  end

  assign scan_older_waiting = older_waiting[scan];

  // A staged writer at the head of its ring holds back every reader of its slot that has not
  // been dispatched, so a stream of readers from other rings cannot starve it. Only a writer at
  // the head of its ring counts, because a reader ahead of it in the same ring must still go.
  logic [NumEntries-1:0] writer_waiting;
  logic scan_writer_waiting;

  always_comb begin
    scan_writer_waiting = 1'b0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      writer_waiting[entry] = entry_staged_i[entry] && !entry_discard_i[entry] &&
          !entry_kill_i[entry] && entry_job_i[entry].uses_slot && entry_job_i[entry].writer &&
          !older_waiting[entry];
      if (entry_t'(entry) != scan && writer_waiting[entry] &&
          entry_job_i[entry].slot == scan_job.slot) begin
        scan_writer_waiting = 1'b1;
      end
    end
  end

  // A signing job reads its slot again after the ladder, so a writer waits until every
  // dispatched reader of the slot is done. Otherwise its reservation would make that read stale.
  always_comb begin
    scan_reader_running = 1'b0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (entry_t'(entry) != scan && entry_dispatched_i[entry] && entry_job_i[entry].uses_slot &&
          !entry_job_i[entry].writer && entry_job_i[entry].slot == scan_job.slot) begin
        scan_reader_running = 1'b1;
      end
    end
  end

  // Slot rules at dispatch
  always_comb begin
    scan_key_wait = 1'b0;
    scan_key_fail = 1'b0;
    if (scan_job.uses_slot) begin
      if (key_sweep_i || entry_zeroize_i[scan]) begin
        scan_key_wait = 1'b1;
      end else if (scan_job.writer) begin
        if ((scan_meta.valid || scan_meta.pending) && scan_meta.owner != scan_job.context_id) begin
          scan_key_fail = 1'b1;
        end else if (scan_meta.pending || scan_reader_running) begin
          scan_key_wait = 1'b1;
        end
      end else if (scan_meta.pending || scan_writer_waiting) begin
        scan_key_wait = 1'b1;
      end else begin
        scan_key_fail = !scan_meta.valid || scan_meta.owner != scan_job.context_id ||
            scan_meta.curve != scan_job.curve ||
            (scan_job.op == OpEcdsaSign && !scan_meta.usage.sign) ||
            (scan_job.op == OpEcdh && !scan_meta.usage.ecdh);
      end
    end
  end

  logic [CoreBits-1:0] ds_core;
  logic ds_bank;
  logic ds_key_fail;
  logic ds_take;
  stage_size_word_t size_word;

  assign ds_core = CoreBits'(ds_entry_q >> 1);
  assign ds_bank = ds_entry_q[0];
  assign ds_hold = ds_state_q != DsScan;
  assign ds_take = ds_state_q == DsScan && scan_staged && !scan_older_waiting && !scan_key_wait;
  assign ds_key_fail = (ds_take && scan_key_fail) ||
      (ds_state_q == DsGrant && key_grant_valid_i && key_grant_denied_i);

  // A job whose staging read failed still takes its slot rules first, and a writer among
  // them still reserves its slot, so the order of checks is the one software sees
  logic ds_stage_fail;
  logic ds_finish;

  assign ds_stage_fail = entry_job_i[ds_entry_q].status != StatusOk;
  assign ds_finish = ds_stage_fail && ((ds_take && !scan_key_fail && !(scan_job.uses_slot &&
      scan_job.writer)) || (ds_state_q == DsGrant && key_grant_valid_i && !key_grant_denied_i));

  always_comb begin
    size_word = '0;
    size_word.key_generation = ds_generation_q;
    size_word.words_p = entry_job_i[ds_entry_q].words_p;
    size_word.words_n = entry_job_i[ds_entry_q].words_n;
    size_word.digest_words = entry_job_i[ds_entry_q].digest_words;
  end

  // Reservations and wipes share the key store port, a wipe first
  logic ds_reserve_ready;

  assign key_reserve_valid_o = wipe_valid_i || ds_state_q == DsReserve;
  assign wipe_ready_o = key_reserve_ready_i;
  assign ds_reserve_ready = key_reserve_ready_i && !wipe_valid_i;

  always_comb begin
    key_reserve_o = '0;
    if (wipe_valid_i) begin
      key_reserve_o.wipe = 1'b1;
      key_reserve_o.slot = wipe_slot_i;
      key_reserve_o.core = wipe_core_i;
    end else begin
      key_reserve_o.slot = scan_job.slot;
      key_reserve_o.context_id = scan_job.context_id;
      key_reserve_o.curve = scan_job.curve;
      key_reserve_o.usage = key_usage_t'(scan_job.usage);
      key_reserve_o.core = ds_core;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ds_state_q <= DsScan;
      ds_entry_q <= '0;
      ds_generation_q <= '0;
    end else begin
      unique case (ds_state_q)
        DsScan: begin
          if (ds_take && !scan_key_fail && !ds_finish) begin
            ds_generation_q <= scan_job.uses_slot ? scan_meta.generation : '0;
            ds_state_q <= (scan_job.uses_slot && scan_job.writer) ? DsReserve : DsSize;
          end else begin
            ds_entry_q <= ds_entry_q + 1'b1;
          end
        end
        DsReserve: begin
          if (ds_reserve_ready) begin
            ds_state_q <= DsGrant;
          end
        end
        DsGrant: begin
          if (key_grant_valid_i) begin
            ds_generation_q <= key_grant_generation_i;
            ds_state_q <= (key_grant_denied_i || ds_stage_fail) ? DsScan : DsSize;
          end
        end
        DsSize: begin
          if (stage_wr_ready_i[ds_core]) begin
            ds_state_q <= DsDispatch;
          end
        end
        DsDispatch: begin
          if (dispatch_ready_i[ds_core]) begin
            ds_state_q <= DsScan;
            ds_entry_q <= ds_entry_q + 1'b1;
          end
        end
        default: ds_state_q <= DsScan;
      endcase
    end
  end

  // Stage write ports, the dispatcher's size word before the front end's stream
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      if (ds_state_q == DsSize && ds_core == CoreBits'(core)) begin
        stage_wr_valid_o[core] = 1'b1;
        stage_wr_o[core] = '{bank: ds_bank, addr: StageSizeAddr, data: size_word};
      end else begin
        stage_wr_valid_o[core] = front_stage_valid_i && front_stage_core_i == CoreBits'(core);
        stage_wr_o[core] = front_stage_wr_i;
      end
      dispatch_valid_o[core] = ds_state_q == DsDispatch && ds_core == CoreBits'(core);
      dispatch_o[core] = '{bank: ds_bank};
    end
  end

  assign front_stage_ready_o = stage_wr_ready_i[front_stage_core_i] &&
      !(ds_state_q == DsSize && ds_core == front_stage_core_i);

  // Job table events
  assign entry_o = ds_entry_q;
  assign hold_o = ds_hold || (ds_take && !scan_key_fail && !ds_finish);
  assign key_fail_o = ds_key_fail;
  assign finish_o = ds_finish;
  assign reserved_o = ds_state_q == DsGrant && key_grant_valid_i && !key_grant_denied_i;
  assign dispatched_o = ds_state_q == DsDispatch && dispatch_ready_i[ds_core];

  logic unused_meta;

  assign unused_meta = ^{scan_meta, scan_job};

`ifndef SYNTHESIS
  // No reader of the slot is running when its writer is dispatched
  logic dispatch_overlap;

  always_comb begin
    dispatch_overlap = 1'b0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      if (entry_t'(entry) != ds_entry_q && entry_dispatched_i[entry] &&
          entry_job_i[entry].uses_slot && !entry_job_i[entry].writer &&
          entry_job_i[entry].slot == entry_job_i[ds_entry_q].slot) begin
        dispatch_overlap = 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) dispatched_o &&
      entry_job_i[ds_entry_q].uses_slot && entry_job_i[ds_entry_q].writer |-> !dispatch_overlap)
  else $error("writer dispatched while a reader of its slot runs");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ds_state_q != DsScan |-> entry_staged_i[ds_entry_q])
  else $error("dispatcher holds an entry that is not staged");
`endif

endmodule
