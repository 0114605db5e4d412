// Job scheduler: ring state, job table, dispatch to cores, abort and zeroize.
// The front end fetches, checks and stages one job at a time into a free staging bank,
// each bank has one job-table entry, and the completion writer drains finished entries.
// A staged job is dispatched after its key-slot rules pass, in ring order within a ring,
// and a core queues it behind its running job, so a busy core starts it right away.
module ipk_sched
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type ring_cfg_t = ipk_pkg::ring_cfg_t,
    parameter type ring_state_t = ipk_pkg::ring_state_t,
    parameter type err_capture_t = ipk_pkg::err_capture_t,
    parameter type window_t = dma_window_t,
    parameter type cmd_t = dma_cmd_t,
    parameter type rd_data_t = dma_rd_data_t,
    parameter type wr_data_t = dma_wr_data_t,
    parameter type wr_rsp_t = dma_wr_rsp_t,
    parameter type stage_wr_t = ipk_pkg::stage_wr_t,
    parameter type stage_rd_req_t = ipk_pkg::stage_rd_req_t,
    parameter type stage_rd_data_t = ipk_pkg::stage_rd_data_t,
    parameter type dispatch_t = ipk_pkg::dispatch_cmd_t,
    parameter type kill_t = ipk_pkg::dispatch_kill_t,
    parameter type done_t = ipk_pkg::core_done_t,
    parameter type key_meta_t = ipk_pkg::key_meta_t,
    parameter type key_zeroize_t = ipk_pkg::key_zeroize_t,
    parameter type key_reserve_t = ipk_pkg::key_reserve_t,
    parameter type job_t = sched_job_t
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Host registers
    input  logic                                         fetch_enable_i,
    input  ring_cfg_t       [    Cfg.num_rings-1:0]      ring_cfg_i,
    input  logic            [    Cfg.num_rings-1:0]      ring_abort_i,
    input  logic            [    Cfg.num_rings-1:0]      ring_reset_i,
    output ring_state_t     [    Cfg.num_rings-1:0]      ring_state_o,
    output logic            [    Cfg.num_rings-1:0]      ring_irq_o,
    output logic            [    Cfg.num_rings-1:0]      ring_reset_done_o,
    output logic                                         err_valid_o,
    output err_capture_t                                 err_o,
    output logic                                         idle_o,
    output logic                                         write_pending_o,
    output logic            [    Cfg.num_cores-1:0]      core_busy_o,
    input  window_t         [ Cfg.num_contexts-1:0]      windows_i,
    // Bus manager
    output logic                                         rd_cmd_valid_o,
    input  logic                                         rd_cmd_ready_i,
    output cmd_t                                         rd_cmd_o,
    input  logic                                         rd_data_valid_i,
    output logic                                         rd_data_ready_o,
    input  rd_data_t                                     rd_data_i,
    output logic                                         wr_cmd_valid_o,
    input  logic                                         wr_cmd_ready_i,
    output cmd_t                                         wr_cmd_o,
    output logic                                         wr_data_valid_o,
    input  logic                                         wr_data_ready_i,
    output wr_data_t                                     wr_data_o,
    input  logic                                         wr_rsp_valid_i,
    output logic                                         wr_rsp_ready_o,
    input  wr_rsp_t                                      wr_rsp_i,
    // Cores
    output logic            [    Cfg.num_cores-1:0]      stage_wr_valid_o,
    input  logic            [    Cfg.num_cores-1:0]      stage_wr_ready_i,
    output stage_wr_t       [    Cfg.num_cores-1:0]      stage_wr_o,
    output logic            [    Cfg.num_cores-1:0]      stage_rd_valid_o,
    input  logic            [    Cfg.num_cores-1:0]      stage_rd_ready_i,
    output stage_rd_req_t   [    Cfg.num_cores-1:0]      stage_rd_o,
    input  logic            [    Cfg.num_cores-1:0]      stage_rd_data_valid_i,
    input  stage_rd_data_t  [    Cfg.num_cores-1:0]      stage_rd_data_i,
    input  logic            [    Cfg.num_cores-1:0][1:0] bank_free_i,
    output logic            [    Cfg.num_cores-1:0]      dispatch_valid_o,
    input  logic            [    Cfg.num_cores-1:0]      dispatch_ready_i,
    output dispatch_t       [    Cfg.num_cores-1:0]      dispatch_o,
    output logic            [    Cfg.num_cores-1:0]      kill_valid_o,
    input  logic            [    Cfg.num_cores-1:0]      kill_ready_i,
    output kill_t           [    Cfg.num_cores-1:0]      kill_o,
    input  logic            [    Cfg.num_cores-1:0]      done_valid_i,
    output logic            [    Cfg.num_cores-1:0]      done_ready_o,
    input  done_t           [    Cfg.num_cores-1:0]      done_i,
    output logic            [    Cfg.num_cores-1:0]      release_valid_o,
    input  logic            [    Cfg.num_cores-1:0]      release_ready_i,
    output logic            [    Cfg.num_cores-1:0]      release_bank_o,
    input  logic            [    Cfg.num_cores-1:0]      busy_i,
    // Key slots
    input  key_meta_t       [Cfg.num_key_slots-1:0]      key_meta_i,
    input  logic                                         key_sweep_i,
    input  logic                                         key_zeroize_valid_i,
    input  key_zeroize_t                                 key_zeroize_i,
    output logic                                         key_reserve_valid_o,
    input  logic                                         key_reserve_ready_i,
    output key_reserve_t                                 key_reserve_o,
    input  logic                                         key_grant_valid_i,
    input  logic                                         key_grant_denied_i,
    input  key_generation_t                              key_grant_generation_i
);

  localparam int unsigned NumRings = Cfg.num_rings;
  localparam int unsigned NumCores = Cfg.num_cores;
  localparam int unsigned NumEntries = 2 * NumCores;
  localparam int unsigned EntryBits = $clog2(NumEntries);
  localparam int unsigned CoreBits = (NumCores > 1) ? $clog2(NumCores) : 1;
  localparam int unsigned OutstandingBits = $clog2(NumEntries + 2);

  typedef logic [EntryBits-1:0] entry_t;

  typedef enum logic [2:0] {
    EnEmpty,
    EnStaging,
    EnStaged,
    EnDispatched,
    EnDone,
    EnWriting
  } entry_state_e;

  // Ring state
  ring_index_t [NumRings-1:0] head_q;
  ring_index_t [NumRings-1:0] cq_tail_q;
  logic [NumRings-1:0] phase_q;
  logic [NumRings-1:0] ring_blocked;
  logic outstanding_any;

  // Job table
  entry_state_e [NumEntries-1:0] entry_state_q;
  job_t [NumEntries-1:0] entry_job_q;
  logic [NumEntries-1:0] entry_discard_q;
  logic [NumEntries-1:0] entry_kill_q;
  status_e [NumEntries-1:0] entry_kill_status_q;
  result_words_t [NumEntries-1:0] entry_words_q;

  // Front end
  logic grant_valid;
  logic grant_ready;
  ring_id_t grant_ring;
  logic front_busy;
  ring_id_t front_ring;
  logic front_fetch;
  logic front_ring_fail;
  axi_addr_t front_fail_addr;
  logic front_claim;
  logic [CoreBits-1:0] front_claim_core;
  logic front_claim_bank;
  logic front_stage_valid;
  logic front_stage_ready;
  logic [CoreBits-1:0] front_stage_core;
  stage_wr_t front_stage_wr;
  curve_id_e rom_curve;
  stage_addr_t rom_index;
  word_t rom_data;
  word_count_t rom_words_p;
  word_count_t rom_words_n;
  logic front_staged;
  logic front_early_valid;
  logic front_early_ready;
  job_t front_job;
  logic front_discard;

  // Completion writer
  logic comp_take;
  entry_t comp_take_entry;
  logic comp_retire;
  ring_id_t comp_retire_ring;
  logic comp_retire_entry_valid;
  entry_t comp_retire_entry;
  logic comp_record_done;
  logic comp_ring_error;
  ring_id_t comp_ring;
  logic comp_busy;
  logic comp_err_valid;
  err_capture_t comp_err;
  logic comp_rd_valid;
  logic [CoreBits-1:0] comp_core;
  stage_rd_req_t comp_rd;
  logic comp_release_valid;
  logic comp_release_bank;
  logic comp_wipe_valid;
  logic comp_wipe_ready;
  key_slot_t comp_wipe_slot;

  // Ring events
  logic [NumRings-1:0] abort_event;
  logic [NumRings-1:0] discard_event;
  logic [NumRings-1:0] discard_event_q;
  logic [NumRings-1:0] front_discard_event;

  function automatic ring_index_t index_mask(logic [RingSizeBits-1:0] size);
    return ring_index_t'((1 << size) - 1);
  endfunction

  // Fetch eligibility
  logic [NumEntries-1:0] bank_open_flat;
  logic [NumCores-1:0][1:0] bank_open;
  logic [NumRings-1:0] may_fetch;
  logic [NumRings-1:0][RingPriorityBits-1:0] ring_priority;
  logic [NumRings-1:0][RingWeightBits-1:0] ring_weight;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      bank_open_flat[entry] = bank_free_i[entry/2][entry%2] && entry_state_q[entry] == EnEmpty;
      bank_open[entry/2][entry%2] = bank_open_flat[entry];
    end
    for (int ring = 0; ring < NumRings; ring++) begin
      may_fetch[ring] = fetch_enable_i && ring_cfg_i[ring].enable && !ring_blocked[ring] &&
          head_q[ring] != ring_cfg_i[ring].tail &&
          ((head_q[ring] + 1'b1) & index_mask(ring_cfg_i[ring].size)) != ring_cfg_i[ring].cq_head &&
          bank_open_flat != '0 && !front_busy;
      ring_priority[ring] = ring_cfg_i[ring].ring_priority;
      ring_weight[ring] = ring_cfg_i[ring].weight;
    end
  end

  ipk_sched_arb #(
      .Cfg         (Cfg),
      .PriorityBits(RingPriorityBits),
      .WeightBits  (RingWeightBits)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (may_fetch),
      .priority_i   (ring_priority),
      .weight_i     (ring_weight),
      .grant_valid_o(grant_valid),
      .grant_ring_o (grant_ring),
      .grant_ready_i(grant_ready)
  );

  ipk_sched_rom u_rom (
      .curve_i  (rom_curve),
      .index_i  (rom_index),
      .data_o   (rom_data),
      .words_p_o(rom_words_p),
      .words_n_o(rom_words_n)
  );

  // The front end also takes each discard one cycle late, which ends a job granted to the ring
  // in the cycle of its discard. Blocking the grant in that cycle would put the completion
  // writer's write response and the register block's reset on the fetch arbiter's path.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_event_q <= '0;
    end else begin
      discard_event_q <= discard_event;
    end
  end

  assign front_discard_event = discard_event | discard_event_q;

  ipk_sched_front #(
      .Cfg       (Cfg),
      .ring_cfg_t(ring_cfg_t),
      .window_t  (window_t),
      .cmd_t     (cmd_t),
      .rd_data_t (rd_data_t),
      .stage_wr_t(stage_wr_t),
      .job_t     (job_t)
  ) u_front (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .grant_valid_i   (grant_valid),
      .grant_ready_o   (grant_ready),
      .grant_ring_i    (grant_ring),
      .grant_cfg_i     (ring_cfg_i[grant_ring]),
      .grant_head_i    (head_q[grant_ring]),
      .windows_i       (windows_i),
      .busy_o          (front_busy),
      .ring_o          (front_ring),
      .fetch_o         (front_fetch),
      .ring_fail_o     (front_ring_fail),
      .ring_fail_addr_o(front_fail_addr),
      .ring_abort_i    (abort_event),
      .ring_discard_i  (front_discard_event),
      .rd_cmd_valid_o  (rd_cmd_valid_o),
      .rd_cmd_ready_i  (rd_cmd_ready_i),
      .rd_cmd_o        (rd_cmd_o),
      .rd_data_valid_i (rd_data_valid_i),
      .rd_data_ready_o (rd_data_ready_o),
      .rd_data_i       (rd_data_i),
      .bank_open_i     (bank_open),
      .claim_o         (front_claim),
      .claim_core_o    (front_claim_core),
      .claim_bank_o    (front_claim_bank),
      .stage_valid_o   (front_stage_valid),
      .stage_ready_i   (front_stage_ready),
      .stage_core_o    (front_stage_core),
      .stage_wr_o      (front_stage_wr),
      .rom_curve_o     (rom_curve),
      .rom_index_o     (rom_index),
      .rom_data_i      (rom_data),
      .rom_words_p_i   (rom_words_p),
      .rom_words_n_i   (rom_words_n),
      .staged_o        (front_staged),
      .early_valid_o   (front_early_valid),
      .early_ready_i   (front_early_ready),
      .job_o           (front_job),
      .discard_o       (front_discard)
  );

  // Entries the completion writer may take
  logic [NumEntries-1:0] entry_done;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      entry_done[entry] = entry_state_q[entry] == EnDone;
    end
  end

  logic comp_rd_ready;
  logic comp_rd_data_valid;
  stage_rd_data_t comp_rd_data;
  logic comp_release_ready;

  assign comp_rd_ready = stage_rd_ready_i[comp_core];
  assign comp_rd_data_valid = stage_rd_data_valid_i[comp_core];
  assign comp_rd_data = stage_rd_data_i[comp_core];
  assign comp_release_ready = release_ready_i[comp_core];

  ipk_sched_comp #(
      .Cfg            (Cfg),
      .ring_cfg_t     (ring_cfg_t),
      .cmd_t          (cmd_t),
      .wr_data_t      (wr_data_t),
      .wr_rsp_t       (wr_rsp_t),
      .stage_rd_req_t (stage_rd_req_t),
      .stage_rd_data_t(stage_rd_data_t),
      .job_t          (job_t),
      .err_capture_t  (err_capture_t)
  ) u_comp (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .entry_done_i         (entry_done),
      .entry_job_i          (entry_job_q),
      .entry_result_words_i (entry_words_q),
      .entry_discard_i      (entry_discard_q),
      .take_o               (comp_take),
      .take_entry_o         (comp_take_entry),
      .early_valid_i        (front_early_valid),
      .early_ready_o        (front_early_ready),
      .early_job_i          (front_job),
      .early_discard_i      (front_discard),
      .ring_cfg_i           (ring_cfg_i),
      .cq_tail_i            (cq_tail_q),
      .phase_i              (phase_q),
      .ring_discard_i       (discard_event),
      .retire_o             (comp_retire),
      .retire_ring_o        (comp_retire_ring),
      .retire_entry_valid_o (comp_retire_entry_valid),
      .retire_entry_o       (comp_retire_entry),
      .record_done_o        (comp_record_done),
      .ring_error_o         (comp_ring_error),
      .ring_o               (comp_ring),
      .busy_o               (comp_busy),
      .write_pending_o      (write_pending_o),
      .err_valid_o          (comp_err_valid),
      .err_o                (comp_err),
      .stage_rd_valid_o     (comp_rd_valid),
      .stage_rd_ready_i     (comp_rd_ready),
      .core_o               (comp_core),
      .stage_rd_o           (comp_rd),
      .stage_rd_data_valid_i(comp_rd_data_valid),
      .stage_rd_data_i      (comp_rd_data),
      .release_valid_o      (comp_release_valid),
      .release_ready_i      (comp_release_ready),
      .release_bank_o       (comp_release_bank),
      .wipe_valid_o         (comp_wipe_valid),
      .wipe_ready_i         (comp_wipe_ready),
      .wipe_slot_o          (comp_wipe_slot),
      .wr_cmd_valid_o       (wr_cmd_valid_o),
      .wr_cmd_ready_i       (wr_cmd_ready_i),
      .wr_cmd_o             (wr_cmd_o),
      .wr_data_valid_o      (wr_data_valid_o),
      .wr_data_ready_i      (wr_data_ready_i),
      .wr_data_o            (wr_data_o),
      .wr_rsp_valid_i       (wr_rsp_valid_i),
      .wr_rsp_ready_o       (wr_rsp_ready_o),
      .wr_rsp_i             (wr_rsp_i)
  );

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      stage_rd_valid_o[core] = comp_rd_valid && comp_core == CoreBits'(core);
      stage_rd_o[core] = comp_rd;
      release_valid_o[core] = comp_release_valid && comp_core == CoreBits'(core);
      release_bank_o[core] = comp_release_bank;
    end
  end

  // Zeroize reach
  logic [Cfg.num_key_slots-1:0] zeroize_slots;
  logic [NumEntries-1:0] zeroize_hit;
  logic [NumEntries-1:0] abort_hit;
  logic [NumEntries-1:0] discard_hit;

  always_comb begin
    for (int slot = 0; slot < Cfg.num_key_slots; slot++) begin
      zeroize_slots[slot] = key_zeroize_valid_i &&
          (key_zeroize_i.all || key_zeroize_i.slot == key_slot_t'(slot));
    end
  end

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      zeroize_hit[entry] = entry_job_q[entry].uses_slot && zeroize_slots[entry_job_q[entry].slot];
      abort_hit[entry]   = abort_event[entry_job_q[entry].ring];
      discard_hit[entry] = discard_event[entry_job_q[entry].ring];
    end
  end

  // Slots zeroized since the front end took its job. A reader fetched before a zeroize of its
  // slot ends with KEY_POLICY, also when it is still being staged.
  logic [Cfg.num_key_slots-1:0] front_zeroized_q;
  logic front_reader_cleared;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_zeroized_q <= '0;
    end else if (!front_busy) begin
      front_zeroized_q <= '0;
    end else begin
      front_zeroized_q <= front_zeroized_q | zeroize_slots;
    end
  end

  assign front_reader_cleared = front_job.uses_slot && !front_job.writer &&
      (front_zeroized_q[front_job.slot] || zeroize_slots[front_job.slot]) &&
      front_job.status != StatusAborted;

  // Dispatcher
  logic [NumEntries-1:0] ds_held;
  logic [NumEntries-1:0] ds_reserve_taken;
  logic [NumEntries-1:0] ds_key_fail;
  logic [NumEntries-1:0] ds_finish;
  logic [NumEntries-1:0] ds_reserved;
  logic [NumEntries-1:0] ds_dispatched;
  logic [NumEntries-1:0] entry_staged;
  logic [NumEntries-1:0] entry_dispatched;
  logic [NumEntries-1:0] entry_ending;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      entry_staged[entry] = entry_state_q[entry] == EnStaged;
      entry_dispatched[entry] = entry_state_q[entry] == EnDispatched;
      entry_ending[entry] = entry_state_q[entry] == EnDone || entry_state_q[entry] == EnWriting;
    end
  end

  ipk_sched_dispatch #(
      .Cfg          (Cfg),
      .stage_wr_t   (stage_wr_t),
      .dispatch_t   (dispatch_t),
      .key_meta_t   (key_meta_t),
      .key_reserve_t(key_reserve_t),
      .job_t        (job_t)
  ) u_dispatch (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .entry_staged_i        (entry_staged),
      .entry_dispatched_i    (entry_dispatched),
      .entry_ending_i        (entry_ending),
      .entry_job_i           (entry_job_q),
      .entry_discard_i       (entry_discard_q),
      .entry_kill_i          (entry_kill_q),
      .entry_zeroize_i       (zeroize_hit),
      .held_o                (ds_held),
      .reserve_taken_o       (ds_reserve_taken),
      .key_fail_o            (ds_key_fail),
      .finish_o              (ds_finish),
      .reserved_o            (ds_reserved),
      .dispatched_o          (ds_dispatched),
      .front_stage_valid_i   (front_stage_valid),
      .front_stage_ready_o   (front_stage_ready),
      .front_stage_core_i    (front_stage_core),
      .front_stage_wr_i      (front_stage_wr),
      .wipe_valid_i          (comp_wipe_valid),
      .wipe_ready_o          (comp_wipe_ready),
      .wipe_slot_i           (comp_wipe_slot),
      .wipe_core_i           (comp_core),
      .stage_wr_valid_o      (stage_wr_valid_o),
      .stage_wr_ready_i      (stage_wr_ready_i),
      .stage_wr_o            (stage_wr_o),
      .dispatch_valid_o      (dispatch_valid_o),
      .dispatch_ready_i      (dispatch_ready_i),
      .dispatch_o            (dispatch_o),
      .key_meta_i            (key_meta_i),
      .key_sweep_i           (key_sweep_i),
      .key_reserve_valid_o   (key_reserve_valid_o),
      .key_reserve_ready_i   (key_reserve_ready_i),
      .key_reserve_o         (key_reserve_o),
      .key_grant_valid_i     (key_grant_valid_i),
      .key_grant_denied_i    (key_grant_denied_i),
      .key_grant_generation_i(key_grant_generation_i)
  );

  // Kill requests, one per core
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      kill_valid_o[core] = 1'b0;
      kill_o[core] = '0;
      for (int bank = 1; bank >= 0; bank--) begin
        if (entry_state_q[2*core+bank] == EnDispatched && entry_kill_q[2*core+bank]) begin
          kill_valid_o[core] = 1'b1;
          kill_o[core] = '{bank: 1'(bank), status: entry_kill_status_q[2*core+bank]};
        end
      end
      done_ready_o[core] = 1'b1;
    end
  end

  // A writer whose reservation ipk_keys has not taken holds no copy of its slot. It stays staged,
  // and a reservation already requested stays open through the sweep.
  logic [NumEntries-1:0] zeroize_end;

  always_comb begin
    for (int entry = 0; entry < NumEntries; entry++) begin
      zeroize_end[entry] = zeroize_hit[entry] && !(entry_state_q[entry] == EnStaged &&
          entry_job_q[entry].writer && !entry_job_q[entry].reserved && !ds_reserve_taken[entry]);
    end
  end

  // Job table updates
  logic [CoreBits-1:0] staged_core;
  logic staged_bank;
  entry_t staged_entry;
  entry_t claim_entry;

  assign staged_core  = front_stage_core;
  assign staged_bank  = front_stage_wr.bank;
  assign staged_entry = entry_t'({staged_core, staged_bank});
  assign claim_entry  = entry_t'({front_claim_core, front_claim_bank});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_state_q <= '{default: EnEmpty};
      entry_job_q <= '0;
      entry_discard_q <= '0;
      entry_kill_q <= '0;
      entry_kill_status_q <= '{default: StatusAborted};
      entry_words_q <= '0;
    end else begin
      if (front_claim) begin
        entry_state_q[claim_entry] <= EnStaging;
        entry_discard_q[claim_entry] <= 1'b0;
        entry_kill_q[claim_entry] <= 1'b0;
        entry_words_q[claim_entry] <= '0;
      end

      if (front_staged) begin
        entry_job_q[staged_entry] <= front_job;
        entry_discard_q[staged_entry] <= front_discard;
        entry_job_q[staged_entry].reserved <= 1'b0;
        entry_state_q[staged_entry] <= (front_discard || front_reader_cleared ||
            (front_job.status != StatusOk && !(front_job.uses_slot &&
            (front_job.status == StatusBusError || front_job.status == StatusBounds)))) ?
            EnDone : EnStaged;
        if (front_reader_cleared) begin
          entry_job_q[staged_entry].status <= StatusKeyPolicy;
        end
      end

      for (int entry = 0; entry < NumEntries; entry++) begin
        logic held;
        held = ds_held[entry];

        // Abort, zeroize and discard end jobs whose status is not yet final
        if (entry_state_q[entry] == EnStaged || entry_state_q[entry] == EnDispatched) begin
          if (discard_hit[entry] || abort_hit[entry] || zeroize_end[entry]) begin
            status_e status;
            status = (zeroize_end[entry] && !abort_hit[entry]) ? StatusKeyPolicy : StatusAborted;
            if (discard_hit[entry]) begin
              entry_discard_q[entry] <= 1'b1;
            end
            if (entry_state_q[entry] == EnStaged && !held) begin
              entry_state_q[entry] <= EnDone;
              entry_job_q[entry].status <= status;
            end else if (!entry_kill_q[entry]) begin
              entry_kill_q[entry] <= 1'b1;
              entry_kill_status_q[entry] <= status;
            end
          end
        end else if (entry_state_q[entry] != EnEmpty && entry_state_q[entry] != EnStaging &&
                     discard_hit[entry]) begin
          // A staging entry still holds its last job, so it takes its discard from the front
          // end at the handoff
          entry_discard_q[entry] <= 1'b1;
        end

        if (kill_valid_o[entry/2] && kill_ready_i[entry/2] && kill_o[entry/2].bank == 1'(entry % 2))
        begin
          entry_kill_q[entry] <= 1'b0;
        end
      end

      for (int entry = 0; entry < NumEntries; entry++) begin
        if (ds_key_fail[entry]) begin
          entry_state_q[entry] <= EnDone;
          entry_job_q[entry].status <= StatusKeyPolicy;
        end
        if (ds_finish[entry]) begin
          entry_state_q[entry] <= EnDone;
        end
        if (ds_reserved[entry]) begin
          entry_job_q[entry].reserved <= 1'b1;
        end
        if (ds_dispatched[entry]) begin
          entry_state_q[entry] <= EnDispatched;
        end
      end

      for (int core = 0; core < NumCores; core++) begin
        if (done_valid_i[core]) begin
          entry_state_q[2*core+32'(done_i[core].bank)] <= EnDone;
          entry_job_q[2*core+32'(done_i[core].bank)].status <= done_i[core].status;
          entry_words_q[2*core+32'(done_i[core].bank)] <= done_i[core].result_words;
          entry_kill_q[2*core+32'(done_i[core].bank)] <= 1'b0;
        end
      end

      if (comp_take) begin
        entry_state_q[comp_take_entry] <= EnWriting;
      end
      if (comp_retire_entry_valid) begin
        entry_state_q[comp_retire_entry] <= EnEmpty;
      end
    end
  end

  // Ring state
  ipk_sched_ring #(
      .Cfg            (Cfg),
      .ring_cfg_t     (ring_cfg_t),
      .ring_state_t   (ring_state_t),
      .OutstandingBits(OutstandingBits)
  ) u_ring (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ring_cfg_i        (ring_cfg_i),
      .ring_abort_i      (ring_abort_i),
      .ring_reset_i      (ring_reset_i),
      .ring_state_o      (ring_state_o),
      .ring_irq_o        (ring_irq_o),
      .ring_reset_done_o (ring_reset_done_o),
      .front_busy_i      (front_busy),
      .front_ring_i      (front_ring),
      .front_fetch_i     (front_fetch),
      .front_ring_fail_i (front_ring_fail),
      .comp_retire_i     (comp_retire),
      .comp_retire_ring_i(comp_retire_ring),
      .comp_record_done_i(comp_record_done),
      .comp_ring_error_i (comp_ring_error),
      .comp_ring_i       (comp_ring),
      .head_o            (head_q),
      .phase_o           (phase_q),
      .cq_tail_o         (cq_tail_q),
      .blocked_o         (ring_blocked),
      .abort_event_o     (abort_event),
      .discard_event_o   (discard_event),
      .outstanding_any_o (outstanding_any)
  );

  // Error capture, the lower ring wins when both sources report in one cycle
  err_capture_t front_err;

  always_comb begin
    front_err = '0;
    front_err.status = StatusBounds;
    front_err.ring = front_ring;
    front_err.ring_error = 1'b1;
    front_err.index = head_q[front_ring];
    front_err.addr = front_fail_addr;
    err_valid_o = front_ring_fail || comp_err_valid;
    err_o = comp_err;
    if (front_ring_fail && (!comp_err_valid || front_ring < comp_err.ring)) begin
      err_o = front_err;
    end
  end

  assign idle_o = !outstanding_any && !front_busy && !comp_busy;
  assign core_busy_o = busy_i;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) front_claim |-> entry_state_q[claim_entry] == EnEmpty)
  else $error("claim of a busy entry");
  assert property (@(posedge clk_i) disable iff (!rst_ni) comp_take |-> entry_state_q[comp_take_entry] == EnDone)
  else $error("completion writer took an unfinished entry");
  for (genvar core = 0; core < NumCores; core++) begin : g_core_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) done_valid_i[core] |->
                     entry_state_q[2*core+32'(done_i[core].bank)] == EnDispatched)
    else $error("done for a bank without a dispatched job");
  end

  // Only the job in the front end is being staged
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_staging_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_state_q[entry] == EnStaging |->
                     front_busy)
    else $error("entry staging without the front end");
  end

  // Abort, discard and zeroize leave no job without an end: a staged job is finished in place,
  // and a job the dispatcher holds or a core runs is marked for a kill
  for (genvar entry = 0; entry < NumEntries; entry++) begin : g_end_checks
    logic ending;
    assign ending = abort_hit[entry] || discard_hit[entry] || zeroize_end[entry];
    assert property (@(posedge clk_i) disable iff (!rst_ni) ending &&
                     entry_state_q[entry] == EnStaged && !ds_held[entry] |=>
                     entry_state_q[entry] == EnDone)
    else $error("staged job not finished by an abort, discard or zeroize");
    assert property (@(posedge clk_i) disable iff (!rst_ni) ending && !entry_kill_q[entry] &&
                     (entry_state_q[entry] == EnDispatched || (entry_state_q[entry] == EnStaged &&
                     ds_held[entry])) |=> entry_kill_q[entry] || entry_state_q[entry] == EnDone)
    else $error("held or running job not marked for a kill by an abort, discard or zeroize");
    assert property (@(posedge clk_i) disable iff (!rst_ni) front_staged &&
                     staged_entry == entry_t'(entry) && discard_event[front_job.ring] |=>
                     entry_discard_q[entry] && entry_state_q[entry] == EnDone)
    else $error("job handed over in the cycle of its ring's discard not discarded");

    // A writer whose reservation ipk_keys has not taken outlives a zeroize of its slot
    assert property (@(posedge clk_i) disable iff (!rst_ni) zeroize_hit[entry] &&
                     !abort_hit[entry] && !discard_hit[entry] && !entry_kill_q[entry] &&
                     entry_state_q[entry] == EnStaged && entry_job_q[entry].writer &&
                     !entry_job_q[entry].reserved && !ds_reserve_taken[entry] |=>
                     entry_state_q[entry] == EnStaged && !entry_kill_q[entry] &&
                     entry_job_q[entry].status == $past(
        entry_job_q[entry].status
    ))
    else $error("zeroize ended a writer whose slot was not yet pending for it");
  end

  // From the first cycle after a ring's discard with no write pending, when the register block
  // may answer a ring reset, no result or record of the ring starts until the ring reset ends
  logic [NumRings-1:0] discard_wait_q;
  logic [NumRings-1:0] discard_closed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_wait_q   <= '0;
      discard_closed_q <= '0;
    end else begin
      for (int ring = 0; ring < NumRings; ring++) begin
        if (ring_reset_done_o[ring]) begin
          discard_wait_q[ring]   <= 1'b0;
          discard_closed_q[ring] <= 1'b0;
        end else if (discard_event[ring] || discard_wait_q[ring]) begin
          discard_wait_q[ring]   <= write_pending_o;
          discard_closed_q[ring] <= discard_closed_q[ring] || !write_pending_o;
        end
      end
    end
  end

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_discard_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) discard_closed_q[ring] |->
                     !(wr_cmd_valid_o && write_pending_o && comp_ring == ring_id_t'(ring)))
    else $error("write of ring %0d started after its discard took effect", ring);
  end
`endif

endmodule
