// Dispatcher of the scheduler. A scan visits one job-table entry a cycle and never stops, and it
// hands a staged job whose ring order and key-slot rules allow it to the dispatch pipe of its
// core, which writes the size word into the bank and sends dispatch. Each core has its own pipe
// and a writer's slot reservation has a pipe of its own, so a busy core or a reservation waiting
// for the key store holds back only its own job. From the cycle a writer is staged at the head of
// its ring until its completion record is written no reader of its slot is taken, and the writer
// waits for the readers already taken.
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
    input  logic            [       NumEntries-1:0] entry_ending_i,
    input  job_t            [       NumEntries-1:0] entry_job_i,
    input  logic            [       NumEntries-1:0] entry_discard_i,
    input  logic            [       NumEntries-1:0] entry_kill_i,
    input  logic            [       NumEntries-1:0] entry_zeroize_i,
    output logic            [       NumEntries-1:0] held_o,
    output logic            [       NumEntries-1:0] reserve_taken_o,
    output logic            [       NumEntries-1:0] key_fail_o,
    output logic            [       NumEntries-1:0] finish_o,
    output logic            [       NumEntries-1:0] reserved_o,
    output logic            [       NumEntries-1:0] dispatched_o,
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

  // Cycles from the first cycle in which a job may go until its dispatch transfer, with its core
  // ready. A writer adds two for its reservation. The scheduler document gives the same figures.
  localparam int unsigned DispatchBound = NumEntries + 2;
  localparam int unsigned WriterBound = NumEntries + 4;

  typedef logic [EntryBits-1:0] entry_t;

  typedef enum logic [1:0] {
    PipeIdle,
    PipeReserve,
    PipeSize,
    PipeDispatch
  } pipe_state_e;

  typedef enum logic [1:0] {
    RsIdle,
    RsRequest,
    RsGrant
  } reserve_state_e;

  entry_t scan_q;
  pipe_state_e [NumCores-1:0] pipe_state_q;
  logic [NumCores-1:0] pipe_bank_q;
  key_generation_t [NumCores-1:0] pipe_generation_q;
  reserve_state_e rs_state_q;
  entry_t rs_entry_q;

  function automatic logic [CoreBits-1:0] core_of(entry_t entry);
    return CoreBits'(entry >> 1);
  endfunction

  function automatic entry_t entry_of(int unsigned core, logic bank);
    return entry_t'(2 * core + 32'(bank));
  endfunction

  // Entries held by a pipe or by the reservation
  logic [NumEntries-1:0] held;

  always_comb begin
    held = '0;
    for (int core = 0; core < NumCores; core++) begin
      if (pipe_state_q[core] != PipeIdle) begin
        held[entry_of(core, pipe_bank_q[core])] = 1'b1;
      end
    end
    if (rs_state_q != RsIdle) begin
      held[rs_entry_q] = 1'b1;
    end
  end

  // Ring order. A job is at the head of its ring when no older job of the ring is staged. The
  // front end stages one job a cycle, so a job is younger than every job already staged when it
  // arrives. An age matrix keeps that order, because a sequence count would wrap while a job
  // waits behind a slot and other rings stage hundreds of jobs past it.
  logic [NumEntries-1:0] staged_seen_q;
  logic [NumEntries-1:0][NumEntries-1:0] older_q;
  logic [NumEntries-1:0][NumEntries-1:0] older;
  logic [NumEntries-1:0] arrived;
  logic [NumEntries-1:0] older_waiting;

  assign arrived = entry_staged_i & ~staged_seen_q;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      older_waiting[entry] = 1'b0;
      for (int other = 0; other < NumEntries; other++) begin
        if (arrived[entry]) begin
          older[other][entry] = other != entry && entry_staged_i[other];
        end else if (arrived[other]) begin
          older[other][entry] = 1'b0;
        end else begin
          older[other][entry] = older_q[other][entry];
        end
        if (older[other][entry] && entry_staged_i[other] &&
            entry_job_i[other].ring == entry_job_i[entry].ring) begin
          older_waiting[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_seen_q <= '0;
      older_q <= '0;
    end else begin
      staged_seen_q <= entry_staged_i;
      older_q <= older;
    end
  end

  // A staged writer at the head of its ring holds back every reader of its slot that has not
  // been taken, so a stream of readers from other rings cannot starve it. Only a writer at the
  // head of its ring counts, because a reader ahead of it in the same ring must still go.
  // A writer taken by a pipe or the reservation, running, or waiting for its results and
  // completion record holds them too. The slot is valid from the writer's commit, but the
  // writer can still fail on its write of Q and wipe the slot.
  logic [NumEntries-1:0] writer_waiting;
  logic [NumEntries-1:0] writer_live;
  logic [NumEntries-1:0] reader_active;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      writer_waiting[entry] = entry_staged_i[entry] && !entry_discard_i[entry] &&
          !entry_kill_i[entry] && entry_job_i[entry].uses_slot && entry_job_i[entry].writer &&
          !older_waiting[entry];
      writer_live[entry] = entry_job_i[entry].uses_slot && entry_job_i[entry].writer &&
          (held[entry] || entry_dispatched_i[entry] ||
          (entry_ending_i[entry] && entry_job_i[entry].reserved));
      reader_active[entry] = (entry_dispatched_i[entry] || held[entry]) &&
          entry_job_i[entry].uses_slot && !entry_job_i[entry].writer;
    end
  end

  // Slot rules at dispatch, for every entry. A signing job reads its slot again after the
  // ladder, so a writer also waits until every reader of the slot already taken is done. A
  // writer waits for another writer of its slot that is taken, running or ending as well,
  // because the first one's failed write of Q wipes the slot by core and would hit the second
  // one's reservation.
  logic [NumEntries-1:0] key_wait;
  logic [NumEntries-1:0] key_fail;
  key_meta_t [NumEntries-1:0] entry_meta;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      logic writer_ahead;
      logic writer_busy;
      logic reader_ahead;
      entry_meta[entry] = key_meta_i[entry_job_i[entry].slot];
      writer_ahead = 1'b0;
      writer_busy = 1'b0;
      reader_ahead = 1'b0;
      for (int other = 0; other < NumEntries; other++) begin
        if (other != entry && entry_job_i[other].slot == entry_job_i[entry].slot) begin
          writer_ahead |= writer_waiting[other] || writer_live[other];
          writer_busy |= writer_live[other];
          reader_ahead |= reader_active[other];
        end
      end

      key_wait[entry] = 1'b0;
      key_fail[entry] = 1'b0;
      if (entry_job_i[entry].uses_slot) begin
        if (key_sweep_i || entry_zeroize_i[entry]) begin
          key_wait[entry] = 1'b1;
        end else if (entry_job_i[entry].writer) begin
          if ((entry_meta[entry].valid || entry_meta[entry].pending) &&
              entry_meta[entry].owner != entry_job_i[entry].context_id) begin
            key_fail[entry] = 1'b1;
          end else if (entry_meta[entry].pending || reader_ahead || writer_busy) begin
            key_wait[entry] = 1'b1;
          end
        end else if (entry_meta[entry].pending || writer_ahead) begin
          key_wait[entry] = 1'b1;
        end else begin
          key_fail[entry] = !entry_meta[entry].valid ||
              entry_meta[entry].owner != entry_job_i[entry].context_id ||
              entry_meta[entry].curve != entry_job_i[entry].curve ||
              (entry_job_i[entry].op == OpEcdsaSign && !entry_meta[entry].usage.sign) ||
              (entry_job_i[entry].op == OpEcdh && !entry_meta[entry].usage.ecdh);
        end
      end
    end
  end

  // Entries that may leave the table now
  logic [NumEntries-1:0] may_go;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      may_go[entry] = entry_staged_i[entry] && !entry_discard_i[entry] && !entry_kill_i[entry] &&
          !held[entry] && !older_waiting[entry] && !key_wait[entry];
    end
  end

  // Scan step. A job whose staging read failed still takes its slot rules first, and a writer
  // among them still reserves its slot, so the order of checks is the one software sees.
  job_t scan_job;
  logic [CoreBits-1:0] scan_core;
  logic scan_go;
  logic scan_writer;
  logic scan_failed;
  logic scan_fail_key;
  logic scan_finish;
  logic scan_reserve;
  logic scan_pipe;
  logic rs_free;

  assign scan_job = entry_job_i[scan_q];
  assign scan_core = core_of(scan_q);
  assign scan_go = may_go[scan_q];
  assign scan_writer = scan_job.uses_slot && scan_job.writer;
  assign scan_failed = scan_job.status != StatusOk;
  assign rs_free = rs_state_q == RsIdle;

  assign scan_fail_key = scan_go && key_fail[scan_q];
  assign scan_finish = scan_go && !key_fail[scan_q] && scan_failed && !scan_writer;
  assign scan_reserve = scan_go && !key_fail[scan_q] && scan_writer && rs_free &&
      (scan_failed || (pipe_state_q[scan_core] == PipeIdle && dispatch_ready_i[scan_core]));
  assign scan_pipe = scan_go && !key_fail[scan_q] && !scan_failed && !scan_writer &&
      pipe_state_q[scan_core] == PipeIdle && dispatch_ready_i[scan_core];

  // Reservations and wipes share the key store port, a wipe first. A reservation that is already
  // on the port stays there until it is taken, because ipk_keys needs a request to stay stable,
  // so a wipe that comes up meanwhile waits for it.
  job_t rs_job;
  logic [CoreBits-1:0] rs_core;
  logic rs_shown_q;
  logic rs_show;
  logic rs_accept;
  logic rs_answer;
  logic rs_failed;

  assign rs_job = entry_job_i[rs_entry_q];
  assign rs_core = core_of(rs_entry_q);
  assign rs_failed = rs_job.status != StatusOk;
  assign rs_show = rs_state_q == RsRequest && (rs_shown_q || !wipe_valid_i);
  assign key_reserve_valid_o = wipe_valid_i || rs_show;
  assign wipe_ready_o = key_reserve_ready_i && !rs_show;
  assign rs_accept = rs_show && key_reserve_ready_i;
  assign rs_answer = rs_state_q == RsGrant && key_grant_valid_i;

  always_comb begin
    key_reserve_o = '0;
    if (!rs_show) begin
      key_reserve_o.wipe = 1'b1;
      key_reserve_o.slot = wipe_slot_i;
      key_reserve_o.core = wipe_core_i;
    end else begin
      key_reserve_o.slot = rs_job.slot;
      key_reserve_o.context_id = rs_job.context_id;
      key_reserve_o.curve = rs_job.curve;
      key_reserve_o.usage = key_usage_t'(rs_job.usage);
      key_reserve_o.core = rs_core;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q <= '0;
      rs_state_q <= RsIdle;
      rs_entry_q <= '0;
      rs_shown_q <= 1'b0;
    end else begin
      scan_q <= scan_q + 1'b1;
      rs_shown_q <= rs_show && !key_reserve_ready_i;

      unique case (rs_state_q)
        RsIdle: begin
          if (scan_reserve) begin
            rs_state_q <= RsRequest;
            rs_entry_q <= scan_q;
          end
        end
        RsRequest: begin
          if (rs_accept) begin
            rs_state_q <= RsGrant;
          end
        end
        RsGrant: begin
          if (key_grant_valid_i) begin
            rs_state_q <= RsIdle;
          end
        end
        default: rs_state_q <= RsIdle;
      endcase
    end
  end

  // Dispatch pipes, one per core
  stage_size_word_t [NumCores-1:0] size_word;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_state_q <= '{default: PipeIdle};
      pipe_bank_q <= '0;
      pipe_generation_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        unique case (pipe_state_q[core])
          PipeIdle: begin
            if ((scan_pipe || (scan_reserve && !scan_failed)) && scan_core == CoreBits'(core)) begin
              pipe_state_q[core] <= scan_pipe ? PipeSize : PipeReserve;
              pipe_bank_q[core] <= scan_q[0];
              pipe_generation_q[core] <= scan_job.uses_slot ? entry_meta[scan_q].generation : '0;
            end
          end
          PipeReserve: begin
            if (rs_answer) begin
              pipe_generation_q[core] <= key_grant_generation_i;
              pipe_state_q[core] <= key_grant_denied_i ? PipeIdle : PipeSize;
            end
          end
          PipeSize: begin
            if (stage_wr_ready_i[core]) begin
              pipe_state_q[core] <= PipeDispatch;
            end
          end
          PipeDispatch: begin
            if (dispatch_ready_i[core]) begin
              pipe_state_q[core] <= PipeIdle;
            end
          end
          default: pipe_state_q[core] <= PipeIdle;
        endcase
      end
    end
  end

  // Stage write ports, a pipe's size word before the front end's stream
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      entry_t entry;
      entry = entry_of(core, pipe_bank_q[core]);
      size_word[core] = '0;
      size_word[core].key_generation = pipe_generation_q[core];
      size_word[core].words_p = entry_job_i[entry].words_p;
      size_word[core].words_n = entry_job_i[entry].words_n;
      size_word[core].digest_words = entry_job_i[entry].digest_words;
      if (pipe_state_q[core] == PipeSize) begin
        stage_wr_valid_o[core] = 1'b1;
        stage_wr_o[core] = '{
            bank: pipe_bank_q[core],
            addr: StageSizeAddr,
            data: size_word[core]
        };
      end else begin
        stage_wr_valid_o[core] = front_stage_valid_i && front_stage_core_i == CoreBits'(core);
        stage_wr_o[core] = front_stage_wr_i;
      end
      dispatch_valid_o[core] = pipe_state_q[core] == PipeDispatch;
      dispatch_o[core] = '{bank: pipe_bank_q[core]};
    end
  end

  assign front_stage_ready_o = stage_wr_ready_i[front_stage_core_i] &&
      pipe_state_q[front_stage_core_i] != PipeSize;

  logic unused_fields;

  assign unused_fields = ^{scan_job, rs_job};

  // Job table events
  always_comb begin
    held_o = held;
    reserve_taken_o = '0;
    key_fail_o = '0;
    finish_o = '0;
    reserved_o = '0;
    dispatched_o = '0;

    key_fail_o[scan_q] = scan_fail_key;
    finish_o[scan_q] = scan_finish;
    held_o[scan_q] = held[scan_q] || scan_reserve || scan_pipe;

    if (rs_accept || rs_state_q == RsGrant) begin
      reserve_taken_o[rs_entry_q] = 1'b1;
    end
    if (rs_answer) begin
      key_fail_o[rs_entry_q] = key_fail_o[rs_entry_q] || key_grant_denied_i;
      finish_o[rs_entry_q]   = finish_o[rs_entry_q] || (!key_grant_denied_i && rs_failed);
      reserved_o[rs_entry_q] = !key_grant_denied_i;
    end

    for (int core = 0; core < NumCores; core++) begin
      if (pipe_state_q[core] == PipeDispatch && dispatch_ready_i[core]) begin
        dispatched_o[entry_of(core, pipe_bank_q[core])] = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // A pipe and the reservation hold only staged entries of their own core, and the reservation
  // of a job that will run is the one its core's pipe waits for
  for (genvar core = 0; core < NumCores; core++) begin : g_pipe_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_state_q[core] != PipeIdle |->
                     entry_staged_i[entry_of(
        core, pipe_bank_q[core]
    )])
    else $error("dispatch pipe holds an entry that is not staged");
    assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_state_q[core] == PipeReserve |->
                     rs_state_q != RsIdle && rs_entry_q == entry_of(
        core, pipe_bank_q[core]
    ))
    else $error("dispatch pipe waits for a reservation it does not own");
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) rs_state_q != RsIdle |->
                   entry_staged_i[rs_entry_q])
  else $error("reservation holds an entry that is not staged");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (scan_reserve || scan_pipe) |->
                   !held[scan_q])
  else $error("dispatcher takes an entry it already holds");

  // Ring order: no older job of the ring is staged when a job is dispatched
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_entry_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatched_o[entry] |->
                     !older_waiting[entry])
    else $error("job dispatched ahead of an older job of its ring");
  end

  // No reader of the slot is running when its writer is dispatched
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_writer_checks
    logic overlap;
    always_comb begin
      overlap = 1'b0;
      for (int other = 0; other < NumEntries; other++) begin
        if (other != entry && entry_dispatched_i[other] && entry_job_i[other].uses_slot &&
            !entry_job_i[other].writer && entry_job_i[other].slot == entry_job_i[entry].slot) begin
          overlap = 1'b1;
        end
      end
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatched_o[entry] &&
                     entry_job_i[entry].uses_slot && entry_job_i[entry].writer |-> !overlap)
    else $error("writer dispatched while a reader of its slot runs");
  end

  // No reader or second writer of a slot is dispatched while a writer of the slot is held,
  // running or ending
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_slot_checks
    logic writer_held;
    always_comb begin
      writer_held = 1'b0;
      for (int other = 0; other < NumEntries; other++) begin
        if (other != entry && entry_job_i[other].uses_slot && entry_job_i[other].writer &&
            entry_job_i[other].slot == entry_job_i[entry].slot && (held[other] ||
            entry_dispatched_i[other] || (entry_ending_i[other] && entry_job_i[other].reserved)))
        begin
          writer_held = 1'b1;
        end
      end
    end
    assert property (@(posedge clk_i) disable iff (!rst_ni) dispatched_o[entry] &&
                     entry_job_i[entry].uses_slot |-> !writer_held)
    else $error("reader or writer dispatched while another writer of its slot is held");
  end

  // Dispatch bound. The count runs while the job may go and its core is ready, or while a pipe
  // holds it and its core stays ready, and it must never reach the bound.
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_bound_checks
    localparam int unsigned Core = entry / 2;
    logic writer;
    logic core_ready;
    logic waiting;
    logic [$clog2(WriterBound+1)-1:0] count_q;

    assign writer = entry_job_i[entry].uses_slot && entry_job_i[entry].writer;
    assign core_ready = dispatch_ready_i[Core] && stage_wr_ready_i[Core] &&
        (!writer || rs_state_q != RsRequest || (key_reserve_ready_i && rs_show));
    assign waiting = core_ready && entry_job_i[entry].status == StatusOk && !dispatched_o[entry] &&
        (held[entry] ? entry_staged_i[entry] : (may_go[entry] && !key_fail[entry] &&
        pipe_state_q[Core] == PipeIdle && (!writer || rs_state_q == RsIdle)));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q <= '0;
      end else begin
        count_q <= waiting ? count_q + 1'b1 : '0;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(count_q) < (writer ? WriterBound : DispatchBound))
    else $error("staged job for a ready core not dispatched within the bound");
  end
`endif

endmodule
