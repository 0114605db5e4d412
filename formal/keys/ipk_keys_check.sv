// Formal harness of ipk_keys at two slots and two cores, with one tracked key word
module ipk_keys_check
  import ipk_pkg::*;
#(
    localparam ipk_cfg_t Cfg = '{
        num_cores: 2,
        num_rings: IpkCfg.num_rings,
        num_contexts: IpkCfg.num_contexts,
        num_key_slots: 2,
        max_words: IpkCfg.max_words,
        rf_entries: IpkCfg.rf_entries,
        staging_words: IpkCfg.staging_words,
        ucode_depth: IpkCfg.ucode_depth,
        axi_addr_width: IpkCfg.axi_addr_width,
        axi_id_width: IpkCfg.axi_id_width,
        reg_addr_width: IpkCfg.reg_addr_width
    },
    localparam int unsigned Cores = Cfg.num_cores,
    localparam int unsigned Slots = Cfg.num_key_slots
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic         [Cores-1:0] req_valid_i,
    input key_req_t     [Cores-1:0] req_i,
    input logic                     reserve_valid_i,
    input key_reserve_t             reserve_i,
    input logic                     zeroize_valid_i,
    input key_zeroize_t             zeroize_i,
    input key_slot_t                tracked_slot_i,
    input logic         [      3:0] tracked_word_i,
    input word_t                    ram_rdata_i
);

  localparam int unsigned RowBits = 4;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned CoreBits = $clog2(Cores);

  logic [Cores-1:0] req_ready;
  logic [Cores-1:0] rsp_valid;
  key_rsp_t [Cores-1:0] rsp;
  logic reserve_ready;
  logic grant_valid;
  logic grant_denied;
  key_generation_t grant_generation;
  key_meta_t [Slots-1:0] meta;
  logic sweep;

  ipk_keys #(
      .Cfg(Cfg)
  ) u_keys (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .req_valid_i       (req_valid_i),
      .req_ready_o       (req_ready),
      .req_i             (req_i),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .reserve_valid_i   (reserve_valid_i),
      .reserve_ready_o   (reserve_ready),
      .reserve_i         (reserve_i),
      .grant_valid_o     (grant_valid),
      .grant_denied_o    (grant_denied),
      .grant_generation_o(grant_generation),
      .zeroize_valid_i   (zeroize_valid_i),
      .zeroize_i         (zeroize_i),
      .meta_o            (meta),
      .sweep_o           (sweep)
  );

  // Start in reset, which may come again at any time
  logic start = 1'b1;

  always_ff @(posedge clk_i) begin
    start <= 1'b0;
  end

  // Environment: slot and core numbers in range, the tracked word fixed
  key_slot_t tracked_slot_q;
  logic [RowBits-1:0] tracked_word_q;

  always_ff @(posedge clk_i) begin
    tracked_slot_q <= tracked_slot_i;
    tracked_word_q <= tracked_word_i;
  end

  always_comb begin
    if (start) begin
      assume (!rst_ni);
    end else begin
      assume (tracked_slot_i == tracked_slot_q && tracked_word_i == tracked_word_q);
    end
    assume (tracked_slot_i < key_slot_t'(Slots));
    assume (reserve_i.slot < key_slot_t'(Slots) && reserve_i.core < CoreIdBits'(Cores));
    assume (zeroize_i.slot < key_slot_t'(Slots));
    for (int core = 0; core < Cores; core++) begin
      assume (req_i[core].slot < key_slot_t'(Slots));
    end
  end

  // Key RAM: the wrapper's stand-in returns ram_rdata_i, which is free except for the
  // tracked word, whose value we keep here. It has no reset, like the macro.
  logic [SlotBits+RowBits-1:0] tracked_addr;
  logic tracked_access;
  logic tracked_write;
  word_t tracked_value;
  word_t read_value_q;
  logic tracked_read_q;

  assign tracked_addr   = {tracked_slot_i[SlotBits-1:0], tracked_word_i};
  assign tracked_access = u_keys.ram_enable && u_keys.ram_addr == tracked_addr;
  assign tracked_write  = tracked_access && u_keys.ram_write;

  always_ff @(posedge clk_i) begin
    if (tracked_write) begin
      tracked_value <= u_keys.ram_wdata;
    end
    read_value_q   <= tracked_value;
    tracked_read_q <= tracked_access && !u_keys.ram_write;
  end

  always_comb begin
    if (!start && tracked_read_q) begin
      assume (ram_rdata_i == read_value_q);
    end
  end

  // Tracked slot state
  logic tracked_valid;
  logic tracked_pending;
  key_generation_t tracked_generation;
  logic sweep_busy;

  assign tracked_valid = u_keys.state[tracked_slot_i[SlotBits-1:0]].valid;
  assign tracked_pending = u_keys.state[tracked_slot_i[SlotBits-1:0]].pending;
  assign tracked_generation = u_keys.state[tracked_slot_i[SlotBits-1:0]].generation;
  assign sweep_busy = u_keys.sweep_busy;

  // Row word written since the slot's generation last moved. A write and a generation step
  // at one edge leave it clean, because the new generation covers the write.
  key_generation_t generation_q;
  logic written_q;
  logic write_q;
  logic changed;

  assign changed = (written_q || write_q) && tracked_generation == generation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      generation_q <= '0;
      written_q <= 1'b1;
      write_q <= 1'b0;
    end else begin
      generation_q <= tracked_generation;
      written_q <= changed;
      write_q <= tracked_write;
    end
  end

  // Requests taken this cycle
  key_req_t request;
  logic core_take;
  logic [CoreBits-1:0] core_pick;
  logic read_take;
  logic tracked_read_take;

  assign request = u_keys.request;
  assign core_take = u_keys.take_core;
  assign core_pick = u_keys.core_pick;
  assign read_take = core_take && request.op == KeyRead;
  assign tracked_read_take = read_take && u_keys.read_ok && request.slot == tracked_slot_i &&
      RowBits'(request.word) == tracked_word_i;

  // Answers expected two cycles after a read is taken
  logic [1:0] expect_valid_q;
  logic [1:0][CoreBits-1:0] expect_core_q;
  logic [1:0] expect_stale_q;
  logic [1:0] expect_tracked_q;
  word_t expect_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_valid_q <= '0;
      expect_core_q <= '0;
      expect_stale_q <= '0;
      expect_tracked_q <= '0;
      expect_data_q <= '0;
    end else begin
      expect_valid_q <= {expect_valid_q[0], read_take};
      expect_core_q <= {expect_core_q[0], core_pick};
      expect_stale_q <= {expect_stale_q[0], u_keys.read_stale};
      expect_tracked_q <= {expect_tracked_q[0], tracked_read_take};
      if (expect_tracked_q[0]) begin
        expect_data_q <= read_value_q;
      end
    end
  end

  key_rsp_t answer;
  logic answer_valid;

  assign answer = rsp[expect_core_q[1]];
  assign answer_valid = rsp_valid[expect_core_q[1]];

  // Sweep history
  logic busy_q;
  logic [Slots-1:0] valid_q;
  logic [Slots-1:0] pending_q;
  logic [Slots-1:0] valid_now;
  logic [Slots-1:0] pending_now;
  logic cleared_q;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      valid_now[slot]   = u_keys.state[slot].valid;
      pending_now[slot] = u_keys.state[slot].pending;
    end
  end

  // Cleared: the tracked slot was reset, zeroized or wiped since its last reservation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b1;
      valid_q <= '0;
      pending_q <= '0;
      cleared_q <= 1'b1;
    end else begin
      busy_q <= sweep_busy;
      valid_q <= valid_now;
      pending_q <= pending_now;
      if (u_keys.zeroize_hit[tracked_slot_i[SlotBits-1:0]] ||
          u_keys.wipe_hit[tracked_slot_i[SlotBits-1:0]]) begin
        cleared_q <= 1'b1;
      end else if (u_keys.take_reserve && u_keys.reserve_ok && reserve_i.slot == tracked_slot_i) begin
        cleared_q <= 1'b0;
      end
    end
  end

  // No slot is granted or written while a sweep runs, and the sweep writes only empty slots
  assert property (@(posedge clk_i) start || !rst_ni || !sweep_busy ||
                   (!reserve_ready && req_ready == '0 && !(u_keys.ram_write && !u_keys.sweep_write)));
  assert property (@(posedge clk_i) start || !rst_ni || !busy_q ||
                   ((valid_now & ~valid_q) == '0 && (pending_now & ~pending_q) == '0));
  assert property (@(posedge clk_i) start || !rst_ni || !u_keys.sweep_write ||
                   (!u_keys.state[u_keys.sweep_slot[SlotBits-1:0]].valid &&
                    !u_keys.state[u_keys.sweep_slot[SlotBits-1:0]].pending));

  // A cleared slot is reserved again only over a swept row
  assert property (@(posedge clk_i) start || !rst_ni || !cleared_q ||
                   !(u_keys.take_reserve && u_keys.reserve_ok && reserve_i.slot == tracked_slot_i) ||
                   tracked_value == '0);

  // A reader gets a word only under the generation it names, and only a word that has not
  // been written since the slot reached that generation
  assert property (@(posedge clk_i) start || !rst_ni || !tracked_read_take ||
                   (!changed && request.generation == tracked_generation));
  assert property (@(posedge clk_i) start || !rst_ni || !expect_valid_q[1] ||
                   (answer_valid && answer.stale == expect_stale_q[1] &&
                    (!answer.stale || (answer.denied && answer.data == '0))));
  assert property (@(posedge clk_i) start || !rst_ni || !expect_tracked_q[1] ||
                   (!answer.denied && answer.data == expect_data_q));

  // Reach: a zeroize sweep with requests waiting, and a reader whose slot moved on
  logic zeroized_live_q;
  logic tracked_read_q2;
  key_generation_t read_generation_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zeroized_live_q   <= 1'b0;
      tracked_read_q2   <= 1'b0;
      read_generation_q <= '0;
    end else begin
      if (zeroize_valid_i && valid_now != '0) begin
        zeroized_live_q <= 1'b1;
      end
      if (tracked_read_take) begin
        tracked_read_q2   <= 1'b1;
        read_generation_q <= request.generation;
      end
    end
  end

  cover property (@(posedge clk_i) !start && rst_ni && zeroized_live_q && sweep_busy && reserve_valid_i &&
                  req_valid_i != '0);
  cover property (@(posedge clk_i) !start && rst_ni && tracked_read_q2 && read_take &&
                  request.slot == tracked_slot_i && request.generation == read_generation_q &&
                  u_keys.read_stale);

endmodule
