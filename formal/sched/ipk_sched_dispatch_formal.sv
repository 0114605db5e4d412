// Formal harness of the dispatcher with two cores (four job-table entries), two rings and
// four key slots. The job table, key store and cores around it are abstract. Each property
// is one immediate assertion over the harness registers.
module ipk_sched_dispatch_formal
  import ipk_pkg::*;
(
    input logic                       clk_i,
    input logic                       rst_ni,
    // Job table environment
    input logic                       stage_new_i,
    input logic            [1:0]      stage_entry_i,
    input logic            [3:0]      end_request_i,
    input logic            [3:0]      done_i,
    input logic            [3:0]      retire_i,
    input logic            [3:0]      kill_request_i,
    input logic            [3:0]      discard_request_i,
    input logic            [3:0]      zeroize_i,
    input logic            [3:0]      new_ring_i,
    input logic            [3:0]      new_context_i,
    input logic            [3:0]      new_uses_slot_i,
    input logic            [3:0]      new_writer_i,
    input logic            [3:0]      new_sign_i,
    input logic            [3:0]      new_failed_i,
    input logic            [3:0][1:0] new_slot_i,
    input logic            [3:0][1:0] new_usage_i,
    // Key store and cores
    input key_meta_t       [3:0]      meta_i,
    input logic                       sweep_i,
    input logic                       reserve_ready_i,
    input logic                       grant_denied_i,
    input key_generation_t            grant_generation_i,
    input logic                       wipe_valid_i,
    input logic            [1:0]      stage_wr_ready_i,
    input logic            [1:0]      dispatch_ready_i,
    input logic                       front_stage_valid_i,
    input logic                       front_stage_core_i
);

  localparam ipk_cfg_t Cfg = '{
      num_cores: 2,
      num_rings: 16,
      num_contexts: 16,
      num_key_slots: 32,
      max_words: 9,
      rf_entries: 32,
      staging_words: 256,
      ucode_depth: 1024,
      axi_addr_width: 40,
      axi_id_width: 4,
      reg_addr_width: 16
  };
  localparam int unsigned Entries = 4;
  localparam int unsigned DispatchBound = Entries + 2;
  localparam int unsigned WriterBound = Entries + 4;

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb assume (rst_ni == started_q);

  // Abstract job table: empty, staged, dispatched or ending (done or writing its completion),
  // with fixed job fields while not empty
  logic [Entries-1:0] staged_q;
  logic [Entries-1:0] dispatched_q;
  logic [Entries-1:0] ending_q;
  logic [Entries-1:0] kill_q;
  logic [Entries-1:0] discard_q;
  logic [Entries-1:0][Entries-1:0] older_q;
  sched_job_t [Entries-1:0] job_q;

  // Dispatcher
  logic [Entries-1:0] held;
  logic [Entries-1:0] reserve_taken;
  logic [Entries-1:0] key_fail;
  logic [Entries-1:0] finish;
  logic [Entries-1:0] reserved;
  logic [Entries-1:0] dispatched;
  logic front_stage_ready;
  logic wipe_ready;
  logic [1:0] stage_wr_valid;
  stage_wr_t [1:0] stage_wr;
  logic [1:0] dispatch_valid;
  dispatch_cmd_t [1:0] dispatch;
  key_meta_t [31:0] key_meta;
  logic reserve_valid;
  key_reserve_t reserve;
  logic grant_valid_q;
  stage_wr_t front_stage_wr;

  always_comb begin
    key_meta = '0;
    for (int slot = 0; slot < 4; slot++) key_meta[slot] = meta_i[slot];
    front_stage_wr = '{bank: 1'b0, addr: StageJobAddr, data: '0};
  end

  ipk_sched_dispatch #(
      .Cfg(Cfg)
  ) dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .entry_staged_i        (staged_q),
      .entry_dispatched_i    (dispatched_q),
      .entry_ending_i        (ending_q),
      .entry_job_i           (job_q),
      .entry_discard_i       (discard_q),
      .entry_kill_i          (kill_q),
      .entry_zeroize_i       (zeroize_i),
      .held_o                (held),
      .reserve_taken_o       (reserve_taken),
      .key_fail_o            (key_fail),
      .finish_o              (finish),
      .reserved_o            (reserved),
      .dispatched_o          (dispatched),
      .front_stage_valid_i   (front_stage_valid_i),
      .front_stage_ready_o   (front_stage_ready),
      .front_stage_core_i    (front_stage_core_i),
      .front_stage_wr_i      (front_stage_wr),
      .wipe_valid_i          (wipe_valid_i),
      .wipe_ready_o          (wipe_ready),
      .wipe_slot_i           ('0),
      .wipe_core_i           (1'b0),
      .stage_wr_valid_o      (stage_wr_valid),
      .stage_wr_ready_i      (stage_wr_ready_i),
      .stage_wr_o            (stage_wr),
      .dispatch_valid_o      (dispatch_valid),
      .dispatch_ready_i      (dispatch_ready_i),
      .dispatch_o            (dispatch),
      .key_meta_i            (key_meta),
      .key_sweep_i           (sweep_i),
      .key_reserve_valid_o   (reserve_valid),
      .key_reserve_ready_i   (reserve_ready_i),
      .key_reserve_o         (reserve),
      .key_grant_valid_i     (grant_valid_q),
      .key_grant_denied_i    (grant_denied_i),
      .key_grant_generation_i(grant_generation_i)
  );

  // Key store: a grant one cycle after a reservation is taken
  logic reserve_take;

  assign reserve_take = reserve_valid && reserve_ready_i && !reserve.wipe;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_q <= 1'b0;
    end else begin
      grant_valid_q <= reserve_take;
    end
  end

  // Table updates. A staged entry the dispatcher does not hold is ended in place by an abort,
  // discard or zeroize; one it holds is marked for a kill or discard instead. An ended entry
  // stays until its completion is retired.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= '0;
      dispatched_q <= '0;
      ending_q <= '0;
      kill_q <= '0;
      discard_q <= '0;
      older_q <= '0;
      job_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (!staged_q[entry] && !dispatched_q[entry] && !ending_q[entry] && stage_new_i &&
            stage_entry_i == 2'(entry)) begin
          sched_job_t job;
          job = '0;
          job.ring = ring_id_t'(new_ring_i[entry]);
          job.context_id = context_id_t'(new_context_i[entry]);
          job.uses_slot = new_uses_slot_i[entry];
          job.writer = new_uses_slot_i[entry] && new_writer_i[entry];
          job.op = job.writer ? OpKeyGen : job.uses_slot ?
              (new_sign_i[entry] ? OpEcdsaSign : OpEcdh) : OpEcdsaVerify;
          job.curve = CurveP256;
          job.slot = key_slot_t'(new_slot_i[entry]);
          job.usage = new_usage_i[entry];
          job.status = new_failed_i[entry] ? StatusBusError : StatusOk;
          job_q[entry] <= job;
          staged_q[entry] <= 1'b1;
          kill_q[entry] <= 1'b0;
          discard_q[entry] <= 1'b0;
          for (int other = 0; other < Entries; other++) begin
            older_q[other][entry] <= staged_q[other] || dispatched_q[other];
            older_q[entry][other] <= 1'b0;
          end
        end

        if (staged_q[entry]) begin
          if (held[entry]) begin
            if (kill_request_i[entry]) kill_q[entry] <= 1'b1;
            if (discard_request_i[entry]) discard_q[entry] <= 1'b1;
          end else if (end_request_i[entry]) begin
            staged_q[entry] <= 1'b0;
            ending_q[entry] <= 1'b1;
          end
          if (key_fail[entry] || finish[entry]) begin
            staged_q[entry] <= 1'b0;
            ending_q[entry] <= 1'b1;
          end
          if (dispatched[entry]) begin
            staged_q[entry] <= 1'b0;
            ending_q[entry] <= 1'b0;
            dispatched_q[entry] <= 1'b1;
          end
        end
        if (dispatched_q[entry] && done_i[entry]) begin
          dispatched_q[entry] <= 1'b0;
          ending_q[entry] <= 1'b1;
        end
        if (ending_q[entry] && retire_i[entry]) ending_q[entry] <= 1'b0;
        if (reserved[entry]) job_q[entry].reserved <= 1'b1;
      end
    end
  end

  // Two rings are live, and a job names one of four slots
  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      assume (job_q[entry].ring < 2);
      assume (job_q[entry].slot < 4);
    end
  end

  // Independent slot rules and ring order, as the scheduler document states them
  logic [Entries-1:0] head;
  logic [Entries-1:0] may_go;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      logic writer_ahead;
      logic writer_busy;
      logic reader_ahead;
      key_meta_t meta;
      sched_job_t job;
      job = job_q[entry];
      meta = meta_i[job.slot[1:0]];
      head[entry] = 1'b1;
      writer_ahead = 1'b0;
      writer_busy = 1'b0;
      reader_ahead = 1'b0;
      for (int other = 0; other < Entries; other++) begin
        if (other != entry && staged_q[other] && job_q[other].ring == job.ring &&
            older_q[other][entry]) begin
          head[entry] = 1'b0;
        end
      end
      for (int other = 0; other < Entries; other++) begin
        logic other_head;
        logic other_live;
        other_head = 1'b1;
        for (int third = 0; third < Entries; third++) begin
          if (third != other && staged_q[third] && job_q[third].ring == job_q[other].ring &&
              older_q[third][other]) begin
            other_head = 1'b0;
          end
        end
        if (other != entry && job_q[other].slot == job.slot && job_q[other].uses_slot) begin
          // A writer at the head of its ring, or one taken, running or ending after its grant
          other_live = held[other] || dispatched_q[other] ||
              (ending_q[other] && job_q[other].reserved);
          if (job_q[other].writer && ((staged_q[other] && !kill_q[other] && !discard_q[other] &&
              other_head) || other_live)) begin
            writer_ahead = 1'b1;
          end
          if (job_q[other].writer && other_live) writer_busy = 1'b1;
          if (!job_q[other].writer && (dispatched_q[other] || held[other])) begin
            reader_ahead = 1'b1;
          end
        end
      end
      may_go[entry] = staged_q[entry] && !kill_q[entry] && !discard_q[entry] && head[entry] &&
          job.status == StatusOk;
      if (job.uses_slot) begin
        if (sweep_i || zeroize_i[entry]) begin
          may_go[entry] = 1'b0;
        end else if (job.writer) begin
          if ((meta.valid || meta.pending) && meta.owner != job.context_id) may_go[entry] = 1'b0;
          if (meta.pending || reader_ahead || writer_busy) may_go[entry] = 1'b0;
        end else begin
          if (meta.pending || writer_ahead || !meta.valid || meta.owner != job.context_id ||
              meta.curve != job.curve || (job.op == OpEcdsaSign && !meta.usage.sign) ||
              (job.op == OpEcdh && !meta.usage.ecdh)) begin
            may_go[entry] = 1'b0;
          end
        end
      end
    end
  end

  // Owned entries: taken by the dispatcher and not yet given back by an event
  logic [Entries-1:0] owned_q;
  logic [Entries-1:0] given_back;

  assign given_back = dispatched | key_fail | finish;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q <= '0;
    end else begin
      owned_q <= held & ~given_back;
    end
  end

  // Writers whose reservation the key store has taken, until their completion is retired or
  // the grant is denied
  logic [Entries-1:0] writer_live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writer_live_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (reserve_taken[entry]) writer_live_q[entry] <= 1'b1;
        if (key_fail[entry] || (ending_q[entry] && retire_i[entry])) begin
          writer_live_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Readers and writers that waited behind such a writer, for the covers
  logic [Entries-1:0] waited_q;
  logic [Entries-1:0] writer_over;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      writer_over[entry] = 1'b0;
      for (int other = 0; other < Entries; other++) begin
        if (other != entry && writer_live_q[other] && job_q[other].uses_slot &&
            job_q[other].writer && job_q[other].slot == job_q[entry].slot) begin
          writer_over[entry] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (!staged_q[entry]) begin
          waited_q[entry] <= 1'b0;
        end else if (writer_over[entry] && job_q[entry].uses_slot) begin
          waited_q[entry] <= 1'b1;
        end
      end
    end
  end

  // Bound counters
  logic [Entries-1:0][3:0] wait_q;
  logic [Entries-1:0] waiting;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      int   core;
      logic writer;
      logic core_ready;
      logic writer_held;
      core = entry / 2;
      writer = job_q[entry].uses_slot && job_q[entry].writer;
      writer_held = 1'b0;
      for (int other = 0; other < Entries; other++) begin
        if (other != entry && held[other] && job_q[other].uses_slot && job_q[other].writer &&
            !job_q[other].reserved) begin
          writer_held = 1'b1;
        end
      end
      core_ready = dispatch_ready_i[core] && stage_wr_ready_i[core] &&
          (!writer || (reserve_ready_i && !wipe_valid_i));
      waiting[entry] = core_ready && job_q[entry].status == StatusOk && !dispatched[entry] &&
          (owned_q[entry] ? staged_q[entry] : (may_go[entry] && !held[entry ^ 1] &&
          !(writer && writer_held)));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        wait_q[entry] <= waiting[entry] ? wait_q[entry] + 1'b1 : '0;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_ni) begin
      for (int core = 0; core < 2; core++) begin
        // One owner per core and bank: the dispatcher writes a size word and sends dispatch
        // only for a staged entry of that bank that it holds
        if (dispatch_valid[core]) begin
          assert (staged_q[2*core+32'(dispatch[core].bank)] &&
                  held[2*core+32'(dispatch[core].bank)]);
        end
        if (stage_wr_valid[core] && stage_wr[core].addr == StageSizeAddr) begin
          assert (staged_q[2*core+32'(stage_wr[core].bank)] &&
                  held[2*core+32'(stage_wr[core].bank)]);
        end
        if (stage_wr_valid[core] && stage_wr[core].addr == StageSizeAddr) begin
          assert (!(front_stage_valid_i && front_stage_ready && front_stage_core_i == 1'(core)));
        end
      end
      if (reserve_valid && !reserve.wipe) begin
        assert (!wipe_ready);
      end
      for (int entry = 0; entry < Entries; entry++) begin
        // Events only for staged entries, and an owned entry is never dropped
        if (given_back[entry]) assert (staged_q[entry]);
        if (owned_q[entry]) assert (staged_q[entry] && (held[entry] || given_back[entry]));
        if (held[entry]) assert (staged_q[entry]);

        // Ring order
        if (dispatched[entry]) assert (head[entry]);

        // No reader or second writer of a slot is dispatched while a writer of that slot holds
        // its reservation
        if (dispatched[entry] && job_q[entry].uses_slot) begin
          assert (!writer_over[entry]);
        end

        // Bound while the core is ready
        if (job_q[entry].uses_slot && job_q[entry].writer) begin
          assert (wait_q[entry] < 4'(WriterBound));
        end else begin
          assert (wait_q[entry] < 4'(DispatchBound));
        end
      end
    end
  end

  // The properties are not vacuous: jobs and writers reach their core, a wait reaches the
  // last cycle of the bound, a writer's reservation waits behind a zeroize, and a reader or a
  // writer that waited behind a writer goes once the writer is retired
  always_comb begin
    if (rst_ni) begin
      cover (dispatched[0] && job_q[0].uses_slot && job_q[0].writer);
      cover (dispatched[3] && job_q[3].uses_slot && !job_q[3].writer);
      cover (dispatched[1] && wait_q[1] == 4'(DispatchBound - 1));
      cover (dispatched[2] && wait_q[2] == 4'(WriterBound - 1));
      cover (reserve_taken[0] && zeroize_i[0]);
      cover (dispatched[3] && !job_q[3].writer && waited_q[3]);
      cover (dispatched[3] && job_q[3].writer && waited_q[3]);
    end
  end

endmodule
