// Key slots: 32 slots in one 512x64 single-port RAM, 16-word row a slot with nine used,
// and the slot metadata in flip-flops. The scheduler (reserve and wipe) and the four cores
// (read, write and commit) share one request slot a cycle, the scheduler first and the
// cores round-robin after it. A host zeroize needs no grant and clears the metadata
// at the next edge. No request is taken while a sweep of the RAM runs.
module ipk_keys
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type key_req_t = ipk_pkg::key_req_t,
    parameter type key_rsp_t = ipk_pkg::key_rsp_t,
    parameter type key_reserve_t = ipk_pkg::key_reserve_t,
    parameter type key_zeroize_t = ipk_pkg::key_zeroize_t,
    parameter type key_meta_t = ipk_pkg::key_meta_t
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic            [    Cfg.num_cores-1:0] req_valid_i,
    output logic            [    Cfg.num_cores-1:0] req_ready_o,
    input  key_req_t        [    Cfg.num_cores-1:0] req_i,
    output logic            [    Cfg.num_cores-1:0] rsp_valid_o,
    output key_rsp_t        [    Cfg.num_cores-1:0] rsp_o,
    input  logic                                    reserve_valid_i,
    output logic                                    reserve_ready_o,
    input  key_reserve_t                            reserve_i,
    output logic                                    grant_valid_o,
    output logic                                    grant_denied_o,
    output key_generation_t                         grant_generation_o,
    input  logic                                    zeroize_valid_i,
    input  key_zeroize_t                            zeroize_i,
    output key_meta_t       [Cfg.num_key_slots-1:0] meta_o,
    output logic                                    sweep_o
);

  localparam int unsigned Cores = Cfg.num_cores;
  localparam int unsigned Slots = Cfg.num_key_slots;
  localparam int unsigned RowWords = 16;
  localparam int unsigned RowBits = $clog2(RowWords);
  localparam int unsigned RamDepth = Slots * RowWords;
  localparam int unsigned CoreBits = (Cores > 1) ? $clog2(Cores) : 1;

  typedef struct packed {
    logic                valid;
    logic                pending;
    context_id_t         owner;
    curve_id_e           curve;
    key_usage_t          usage;
    key_generation_t     generation;
    logic                writer_live;
    logic [CoreBits-1:0] writer;
  } slot_state_t;

  slot_state_t state[Slots];
  logic sweep_busy;

  // Request arbitration, the scheduler first
  logic [CoreBits-1:0] round_robin;
  logic [CoreBits-1:0] core_pick;
  logic core_any;
  logic take_reserve;
  logic take_core;

  always_comb begin
    core_pick = round_robin;
    core_any  = 1'b0;
    for (int offset = Cores - 1; offset >= 0; offset--) begin
      logic [CoreBits-1:0] candidate;
      candidate = round_robin + CoreBits'(offset);
      if (req_valid_i[candidate]) begin
        core_pick = candidate;
        core_any  = 1'b1;
      end
    end
  end

  assign take_reserve = !sweep_busy && reserve_valid_i;
  assign take_core = !sweep_busy && !reserve_valid_i && core_any;
  assign reserve_ready_o = take_reserve;

  always_comb begin
    req_ready_o = '0;
    req_ready_o[core_pick] = take_core;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_robin <= '0;
    end else if (take_core) begin
      round_robin <= (core_pick == CoreBits'(Cores - 1)) ? '0 : core_pick + 1'b1;
    end
  end

  // Policy checks
  key_req_t request;
  slot_state_t request_slot;
  slot_state_t reserve_slot;
  logic usage_ok;
  logic read_ok;
  logic read_stale;
  logic writer_ok;
  logic write_ok;
  logic commit_ok;
  logic reserve_ok;
  logic sched_wipe_ok;

  assign request = req_i[core_pick];
  assign request_slot = state[request.slot];
  assign reserve_slot = state[reserve_i.slot];

  logic unused_reserve_fields;

  assign unused_reserve_fields = ^{reserve_slot.curve, reserve_slot.usage};

  assign usage_ok = request.usage != '0 && (request.usage & ~request_slot.usage) == '0;
  assign read_stale = request_slot.generation != request.generation;
  assign read_ok = request.op == KeyRead && request_slot.valid && !request_slot.pending &&
      request_slot.owner == request.context_id && request_slot.curve == request.curve &&
      usage_ok && !read_stale && request.word < word_count_t'(KeyWords);
  assign writer_ok = request_slot.writer_live && request_slot.writer == core_pick;
  assign write_ok = request.op == KeyWrite && writer_ok && request_slot.pending &&
      request_slot.owner == request.context_id && request.word < word_count_t'(KeyWords);
  assign commit_ok = request.op == KeyCommit && writer_ok && request_slot.pending;

  // A slot held by another context is left exactly as it was
  assign reserve_ok = !reserve_i.wipe &&
      (!(reserve_slot.valid || reserve_slot.pending) || reserve_slot.owner == reserve_i.context_id);
  assign sched_wipe_ok = reserve_i.wipe && reserve_slot.writer_live &&
      reserve_slot.writer == CoreBits'(reserve_i.core);

  // Metadata update
  logic [Slots-1:0] zeroize_hit;
  logic [Slots-1:0] wipe_hit;

  always_comb begin
    for (int index = 0; index < Slots; index++) begin
      zeroize_hit[index] = zeroize_valid_i && (zeroize_i.all || zeroize_i.slot == key_slot_t'(index));
      wipe_hit[index] = take_reserve && sched_wipe_ok && reserve_i.slot == key_slot_t'(index);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int index = 0; index < Slots; index++) begin
        state[index] <= '0;
      end
    end else begin
      for (int index = 0; index < Slots; index++) begin
        slot_state_t next;
        next = state[index];

        if (take_reserve && reserve_ok && reserve_i.slot == key_slot_t'(index)) begin
          next.valid = 1'b0;
          next.pending = 1'b1;
          next.owner = reserve_i.context_id;
          next.curve = reserve_i.curve;
          next.usage = reserve_i.usage;
          next.generation = next.generation + 1'b1;
          next.writer_live = 1'b1;
          next.writer = CoreBits'(reserve_i.core);
        end

        if (take_core && commit_ok && request.slot == key_slot_t'(index)) begin
          next.valid = 1'b1;
          next.pending = 1'b0;
          next.generation = next.generation + 1'b1;
        end

        // Each event counts once, so a zeroize on top of a grant or wipe adds two
        if (wipe_hit[index]) begin
          next = '0;
          next.generation = state[index].generation + 1'b1;
        end

        if (zeroize_hit[index]) begin
          key_generation_t generation;
          generation = next.generation + 1'b1;
          next = '0;
          next.generation = generation;
        end

        state[index] <= next;
      end
    end
  end

  // Grant answer to the scheduler
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_valid_o <= 1'b0;
      grant_denied_o <= 1'b0;
      grant_generation_o <= '0;
    end else begin
      grant_valid_o <= take_reserve && !reserve_i.wipe;
      if (take_reserve && !reserve_i.wipe) begin
        grant_denied_o <= !reserve_ok;
        grant_generation_o <= reserve_slot.generation + key_generation_t'(reserve_ok);
      end
    end
  end

  // Sweep
  logic sweep_write;
  key_slot_t sweep_slot;
  logic [RowBits-1:0] sweep_word;

  ipk_keys_sweep #(
      .Cfg     (Cfg),
      .RowWords(RowWords)
  ) u_sweep (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .mark_i    (zeroize_hit | wipe_hit),
      .report_i  (zeroize_hit),
      .busy_o    (sweep_busy),
      .reported_o(sweep_o),
      .write_o   (sweep_write),
      .slot_o    (sweep_slot),
      .word_o    (sweep_word)
  );

  // Key RAM
  logic ram_enable;
  logic ram_write;
  logic [$clog2(RamDepth)-1:0] ram_addr;
  word_t ram_wdata;
  word_t ram_rdata;

  always_comb begin
    ram_enable = 1'b0;
    ram_write  = 1'b0;
    ram_addr   = {request.slot, RowBits'(request.word)};
    ram_wdata  = '0;
    if (sweep_write) begin
      ram_enable = 1'b1;
      ram_write  = 1'b1;
      ram_addr   = {sweep_slot, sweep_word};
    end else if (take_core && (read_ok || write_ok)) begin
      ram_enable = 1'b1;
      ram_write  = write_ok;
      ram_wdata  = write_ok ? request.data : '0;
    end
  end

  ipk_ram_1p #(
      .Depth(RamDepth),
      .Width(WordBits)
  ) u_ram (
      .clk_i   (clk_i),
      .enable_i(ram_enable),
      .write_i (ram_write),
      .addr_i  (ram_addr),
      .wdata_i (ram_wdata),
      .rdata_o (ram_rdata)
  );

  // Core answers, two cycles after the request
  logic pipe_valid;
  logic [CoreBits-1:0] pipe_core;
  logic pipe_read;
  logic pipe_denied;
  logic pipe_stale;
  logic answer_valid;
  logic [CoreBits-1:0] answer_core;
  key_rsp_t answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid <= 1'b0;
      pipe_core <= '0;
      pipe_read <= 1'b0;
      pipe_denied <= 1'b0;
      pipe_stale <= 1'b0;
      answer_valid <= 1'b0;
      answer_core <= '0;
      answer <= '0;
    end else begin
      pipe_valid <= take_core;
      if (take_core) begin
        pipe_core   <= core_pick;
        pipe_read   <= read_ok;
        pipe_denied <= !(read_ok || write_ok || commit_ok);
        pipe_stale  <= request.op == KeyRead && read_stale;
      end

      // Key data stays only for the cycle of its answer
      answer_valid <= pipe_valid;
      answer.data  <= pipe_valid && pipe_read ? ram_rdata : '0;
      if (pipe_valid) begin
        answer_core   <= pipe_core;
        answer.denied <= pipe_denied;
        answer.stale  <= pipe_stale;
      end
    end
  end

  // Each core sees only its own answer
  always_comb begin
    for (int core = 0; core < Cores; core++) begin
      rsp_valid_o[core] = answer_valid && answer_core == CoreBits'(core);
      rsp_o[core] = rsp_valid_o[core] ? answer : '0;
    end
  end

  // Metadata view, no key bits
  always_comb begin
    for (int index = 0; index < Slots; index++) begin
      meta_o[index].valid = state[index].valid;
      meta_o[index].pending = state[index].pending;
      meta_o[index].owner = state[index].owner;
      meta_o[index].curve = state[index].curve;
      meta_o[index].usage = state[index].usage;
      meta_o[index].generation = state[index].generation;
    end
  end

`ifndef SYNTHESIS
  // Key words reach a core only as the answer to its own permitted read
  for (genvar core = 0; core < Cores; core++) begin : g_core_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     rsp_o[core].data != '0 |-> rsp_valid_o[core] && answer_core == CoreBits'(core))
    else $error("key data on a core port without its own answer");
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_valid_i[core] && !req_ready_o[core] |=> req_valid_i[core] && $stable(
        req_i[core]
    ))
    else $error("key request changed while stalled");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   answer_valid && (answer.denied || answer.stale) |-> answer.data == '0)
  else $error("denied key answer carries data");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !answer_valid |-> answer.data == '0)
  else $error("key data kept after its answer");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_enable && ram_write && ram_wdata != '0 |-> take_core && write_ok && !sweep_write)
  else $error("key RAM written outside a permitted write");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_busy |-> !reserve_ready_o && req_ready_o == '0)
  else $error("key request taken during a sweep");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_reserve && !reserve_i.wipe &&
                   !reserve_slot.valid && !reserve_slot.pending && !zeroize_hit[reserve_i.slot] |=>
                   grant_valid_o && !grant_denied_o && state[$past(
      reserve_i.slot
  )].pending)
  else $error("reservation of an empty slot not granted");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(req_ready_o))
  else $error("more than one key request taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reserve_valid_i && !reserve_ready_o |=> reserve_valid_i && $stable(
      reserve_i
  ))
  else $error("key reservation changed while stalled");
  assert property (@(posedge clk_i) !rst_ni |-> !reserve_ready_o && req_ready_o == '0)
  else $error("key request taken during reset");

  // Sweeps touch only empty slots, and no slot fills while one runs
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   sweep_write |-> !state[sweep_slot].valid && !state[sweep_slot].pending)
  else $error("key sweep writes a slot that holds a key");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ram_enable && ram_write && sweep_busy |-> sweep_write)
  else $error("key RAM written by a core during a sweep");

  // Row writes since each slot's generation last moved. A write and a generation step at
  // one edge count as clean, because the new generation covers the write.
  localparam int unsigned RamAddrBits = $clog2(RamDepth);

  logic [Slots-1:0] row_write_q;
  logic [Slots-1:0] row_dirty_q;
  logic [Slots-1:0] row_dirty;
  key_generation_t generation_q[Slots];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_write_q  <= '0;
      row_dirty_q  <= '1;
      generation_q <= '{default: '0};
    end else begin
      for (int index = 0; index < Slots; index++) begin
        row_write_q[index] <= ram_enable && ram_write &&
            ram_addr[RamAddrBits-1:RowBits] == (RamAddrBits - RowBits)'(index);
        generation_q[index] <= state[index].generation;
      end
      row_dirty_q <= row_dirty;
    end
  end

  for (genvar index = 0; index < Slots; index++) begin : g_slot_checks
    assign row_dirty[index] = (row_dirty_q[index] || row_write_q[index]) &&
        state[index].generation == generation_q[index];

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sweep_busy && !state[index].valid && !state[index].pending |=>
                     !state[index].valid && !state[index].pending)
    else $error("key slot %0d filled during a sweep", index);
  end

  // A reader sees a word only under the generation it names, unchanged since then
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_core && read_ok |-> !row_dirty[request.slot] &&
                   request.generation == request_slot.generation)
  else $error("key read served from a row written under its generation");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   take_core && request.op == KeyRead && read_stale |-> ##2
                   answer_valid && answer.stale && answer.denied && answer.data == '0)
  else $error("stale key read answered with data");
`endif

endmodule
