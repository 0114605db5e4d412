// Scheduler front end: descriptor fetch, check and staging, one job at a time.
// A granted ring is checked against its context window, then one descriptor is read,
// decoded and range-checked, and for a job that passes we claim a free staging bank and
// stream the job word, the curve table and the operand block into it. A job that fails
// before it holds a bank leaves through the early port, every other one through the
// staged port with its status, so the job table sees each fetched descriptor once.
module ipk_sched_front
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type ring_cfg_t = ipk_pkg::ring_cfg_t,
    parameter type window_t = dma_window_t,
    parameter type cmd_t = dma_cmd_t,
    parameter type rd_data_t = dma_rd_data_t,
    parameter type stage_wr_t = ipk_pkg::stage_wr_t,
    parameter type job_t = sched_job_t,
    localparam int unsigned CoreBits = (Cfg.num_cores > 1) ? $clog2(Cfg.num_cores) : 1
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    // Ring grant
    input  logic                                    grant_valid_i,
    output logic                                    grant_ready_o,
    input  ring_id_t                                grant_ring_i,
    input  ring_cfg_t                               grant_cfg_i,
    input  ring_index_t                             grant_head_i,
    input  window_t     [Cfg.num_contexts-1:0]      windows_i,
    output logic                                    busy_o,
    output ring_id_t                                ring_o,
    // Ring events
    output logic                                    fetch_o,
    output logic                                    ring_fail_o,
    output axi_addr_t                               ring_fail_addr_o,
    input  logic        [   Cfg.num_rings-1:0]      ring_abort_i,
    input  logic        [   Cfg.num_rings-1:0]      ring_discard_i,
    // Bus manager reads
    output logic                                    rd_cmd_valid_o,
    input  logic                                    rd_cmd_ready_i,
    output cmd_t                                    rd_cmd_o,
    input  logic                                    rd_data_valid_i,
    output logic                                    rd_data_ready_o,
    input  rd_data_t                                rd_data_i,
    // Staging banks
    input  logic        [   Cfg.num_cores-1:0][1:0] bank_open_i,
    output logic                                    claim_o,
    output logic        [        CoreBits-1:0]      claim_core_o,
    output logic                                    claim_bank_o,
    output logic                                    stage_valid_o,
    input  logic                                    stage_ready_i,
    output logic        [        CoreBits-1:0]      stage_core_o,
    output stage_wr_t                               stage_wr_o,
    // Curve ROM tables, one word a cycle
    output curve_id_e                               rom_curve_o,
    output stage_addr_t                             rom_index_o,
    input  word_t                                   rom_data_i,
    input  word_count_t                             rom_words_p_i,
    input  word_count_t                             rom_words_n_i,
    // Finished jobs
    output logic                                    staged_o,
    output logic                                    early_valid_o,
    input  logic                                    early_ready_i,
    output job_t                                    job_o,
    output logic                                    discard_o
);

  localparam int unsigned NumCores = Cfg.num_cores;
  localparam int unsigned DescWords = 8;
  localparam int unsigned DescIndexBits = $clog2(DescWords);

  typedef logic [DmaWordsBits-1:0] dma_words_t;

  typedef enum logic [3:0] {
    FrIdle,
    FrRingCheck,
    FrDescCmd,
    FrDescData,
    FrDecode,
    FrHeaderCmd,
    FrHeaderData,
    FrRange,
    FrClaim,
    FrJobWord,
    FrCurveRom,
    FrTableCmd,
    FrTableData,
    FrOperandCmd,
    FrOperandData,
    FrFinish
  } state_e;

  state_e state_q;
  job_t job_q;
  ring_cfg_t cfg_q;
  window_t window_q;
  word_t [DescWords-1:0] desc_q;
  logic [DescIndexBits-1:0] desc_count_q;
  logic abort_q;
  logic discard_q;
  logic claimed_q;
  logic [CoreBits-1:0] core_q;
  logic bank_q;
  stage_addr_t count_q;
  logic data_error_q;
  logic data_bounds_q;
  axi_addr_t data_error_addr_q;
  axi_addr_t error_addr;
  logic curve_binary_q;
  logic loaded_q;
  logic key_in_slot_q;
  logic cofactored_q;
  dma_words_t table_words;
  dma_words_t operand_words;
  axi_addr_t operand_addr_q;
  axi_addr_t curve_addr_q;
  logic header_inside;
  stage_addr_t rom_fetch_q;
  logic rom_hold_valid_q;
  word_t rom_hold_q;
  dma_words_t rom_length;
  logic rom_take;
  logic rom_load;

  // Descriptor fields and checks
  job_op_e opcode;
  logic [7:0] curve_code;
  logic [3:0] flags;
  key_slot_t slot;
  axi_addr_t operand_addr;
  axi_addr_t result_addr;
  axi_addr_t curve_addr;
  logic op_sign_verify;
  logic op_writer;
  logic slot_named;
  logic curve_loaded;
  logic fields_bad;
  logic key_policy_bad;
  word_count_t digest_words;
  logic header_binary;
  word_count_t header_wp;
  word_count_t header_wn;
  logic header_bad;
  logic header_form_bad;

  ipk_sched_decode u_decode (
      .desc_i           (desc_q),
      .header_i         (rd_data_i.data),
      .opcode_o         (opcode),
      .curve_code_o     (curve_code),
      .flags_o          (flags),
      .slot_o           (slot),
      .operand_addr_o   (operand_addr),
      .result_addr_o    (result_addr),
      .curve_addr_o     (curve_addr),
      .op_sign_verify_o (op_sign_verify),
      .op_writer_o      (op_writer),
      .slot_named_o     (slot_named),
      .curve_loaded_o   (curve_loaded),
      .fields_bad_o     (fields_bad),
      .key_policy_bad_o (key_policy_bad),
      .digest_words_o   (digest_words),
      .header_binary_o  (header_binary),
      .header_wp_o      (header_wp),
      .header_wn_o      (header_wn),
      .header_bad_o     (header_bad),
      .header_form_bad_o(header_form_bad)
  );

  // Block lengths and window checks
  logic ring_inside;
  logic queue_inside;
  logic table_inside;
  logic operand_inside;
  logic result_inside;

  ipk_sched_range #(
      .ring_cfg_t(ring_cfg_t),
      .window_t  (window_t),
      .job_t     (job_t)
  ) u_range (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_i           (job_q),
      .cfg_i           (cfg_q),
      .window_i        (window_q),
      .loaded_i        (loaded_q),
      .binary_i        (curve_binary_q),
      .key_in_slot_i   (key_in_slot_q),
      .curve_addr_i    (curve_addr_q),
      .operand_addr_i  (operand_addr_q),
      .load_i          (state_q == FrRange),
      .table_words_o   (table_words),
      .operand_words_o (operand_words),
      .rom_length_o    (rom_length),
      .ring_inside_o   (ring_inside),
      .queue_inside_o  (queue_inside),
      .header_inside_o (header_inside),
      .table_inside_o  (table_inside),
      .operand_inside_o(operand_inside),
      .result_inside_o (result_inside)
  );

  // Bank choice, a core with both banks open first so idle cores fill before busy ones
  logic bank_found;
  logic [CoreBits-1:0] bank_core;
  logic bank_index;

  always_comb begin
    bank_found = 1'b0;
    bank_core  = '0;
    bank_index = 1'b0;
    for (int core = NumCores - 1; core >= 0; core--) begin
      if (bank_open_i[core] != '0) begin
        bank_found = 1'b1;
        bank_core  = CoreBits'(core);
        bank_index = !bank_open_i[core][0];
      end
    end
    for (int core = NumCores - 1; core >= 0; core--) begin
      if (bank_open_i[core] == 2'b11) begin
        bank_core  = CoreBits'(core);
        bank_index = 1'b0;
      end
    end
  end

  // Job word
  stage_job_word_t job_word;

  always_comb begin
    job_word = '0;
    job_word.op = job_q.op;
    job_word.curve = job_q.curve;
    job_word.flags = {4'b0, cofactored_q, job_q.usage, key_in_slot_q};
    job_word.slot = job_q.slot;
    job_word.context_id = job_q.context_id;
    job_word.digest_bits = desc_q[0][47:32];
  end

  // Read data routing
  logic data_beat;
  logic data_last;

  assign data_beat  = rd_data_valid_i && rd_data_ready_o;

  // The first failing burst of a command names the error
  assign error_addr = data_error_q ? data_error_addr_q : rd_data_i.error_addr;
  assign data_last  = data_beat && rd_data_i.last;

  always_comb begin
    rd_data_ready_o = 1'b0;
    unique case (state_q)
      FrDescData, FrHeaderData: rd_data_ready_o = 1'b1;
      FrTableData, FrOperandData: begin
        rd_data_ready_o = stage_ready_i || data_error_q || rd_data_i.error || abort_q || discard_q;
      end
      default: begin
      end
    endcase
  end

  always_comb begin
    stage_valid_o = 1'b0;
    stage_core_o = core_q;
    stage_wr_o = '0;
    stage_wr_o.bank = bank_q;
    unique case (state_q)
      FrJobWord: begin
        stage_valid_o   = 1'b1;
        stage_wr_o.addr = StageJobAddr;
        stage_wr_o.data = job_word;
      end
      FrCurveRom: begin
        stage_valid_o   = rom_hold_valid_q && !abort_q && !discard_q;
        stage_wr_o.addr = StageCurveAddr + count_q;
        stage_wr_o.data = rom_hold_q;
      end
      FrTableData, FrOperandData: begin
        stage_valid_o = rd_data_valid_i && !rd_data_i.error && !data_error_q && !abort_q &&
            !discard_q;
        stage_wr_o.addr = (state_q == FrTableData ? StageCurveAddr : StageOperandAddr) + count_q;
        stage_wr_o.data = rd_data_i.data;
      end
      default: begin
      end
    endcase
  end

  assign rom_curve_o = (state_q == FrDecode) ? curve_id_e'(curve_code) : job_q.curve;
  assign rom_index_o = rom_fetch_q;

  // ROM table words pass through a holding register, so the table lookup and the stage
  // write to the core sit in separate cycles

  assign rom_take = state_q == FrCurveRom && stage_valid_o && stage_ready_i;
  assign rom_load = state_q == FrCurveRom && (!rom_hold_valid_q || rom_take) &&
      dma_words_t'(rom_fetch_q) < rom_length;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rom_fetch_q <= '0;
      rom_hold_valid_q <= 1'b0;
    end else if (state_q != FrCurveRom) begin
      rom_fetch_q <= '0;
      rom_hold_valid_q <= 1'b0;
    end else if (rom_load) begin
      rom_fetch_q <= rom_fetch_q + 1'b1;
      rom_hold_valid_q <= 1'b1;
    end else if (rom_take) begin
      rom_hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rom_load) begin
      rom_hold_q <= rom_data_i;
    end
  end

  // Read commands
  always_comb begin
    rd_cmd_valid_o = 1'b0;
    rd_cmd_o = '0;
    rd_cmd_o.context_id = cfg_q.context_id;
    unique case (state_q)
      FrDescCmd: begin
        rd_cmd_valid_o = 1'b1;
        rd_cmd_o.addr  = cfg_q.ring_base + axi_addr_t'({job_q.index, 6'b0});
        rd_cmd_o.words = dma_words_t'(DescWords);
      end
      FrHeaderCmd: begin
        rd_cmd_valid_o = header_inside;
        rd_cmd_o.addr  = curve_addr_q;
        rd_cmd_o.words = dma_words_t'(1);
      end
      FrTableCmd: begin
        rd_cmd_valid_o = 1'b1;
        rd_cmd_o.addr  = curve_addr_q;
        rd_cmd_o.words = table_words;
      end
      FrOperandCmd: begin
        rd_cmd_valid_o = 1'b1;
        rd_cmd_o.addr  = operand_addr_q;
        rd_cmd_o.words = operand_words;
      end
      default: begin
      end
    endcase
  end

  // Abort and discard of the job in hand
  logic hit_abort;
  logic hit_discard;
  logic stopped;

  assign hit_abort = state_q != FrIdle && ring_abort_i[job_q.ring];
  assign hit_discard = state_q != FrIdle && ring_discard_i[job_q.ring];
  assign stopped = abort_q || discard_q || job_q.status != StatusOk;

  // Handoff
  assign grant_ready_o = state_q == FrIdle;
  assign busy_o = state_q != FrIdle;
  assign ring_o = job_q.ring;
  assign claim_core_o = bank_core;
  assign claim_bank_o = bank_index;
  assign claim_o = state_q == FrClaim && !stopped && table_inside && operand_inside &&
      result_inside && bank_found;
  assign staged_o = state_q == FrFinish && claimed_q;
  assign early_valid_o = state_q == FrFinish && !claimed_q;
  // An abort or discard in the handoff cycle is not yet in abort_q or discard_q, so the
  // handoff carries it too. Otherwise the job would leave as if it had come after the event.
  assign discard_o = discard_q || hit_discard;

  always_comb begin
    job_o = job_q;
    if ((abort_q || hit_abort) && job_q.status == StatusOk && !discard_o) begin
      job_o.status = StatusAborted;
    end
  end

  assign fetch_o = state_q == FrDescCmd && rd_cmd_ready_i;
  assign ring_fail_o = state_q == FrRingCheck && !abort_q && !discard_q &&
      !(ring_inside && queue_inside);
  assign ring_fail_addr_o = ring_inside ? cfg_q.cq_base : cfg_q.ring_base;

  // State machine
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FrIdle;
      job_q <= '0;
      cfg_q <= '0;
      window_q <= '0;
      desc_q <= '0;
      desc_count_q <= '0;
      abort_q <= 1'b0;
      discard_q <= 1'b0;
      claimed_q <= 1'b0;
      core_q <= '0;
      bank_q <= 1'b0;
      count_q <= '0;
      data_error_q <= 1'b0;
      data_bounds_q <= 1'b0;
      data_error_addr_q <= '0;
      curve_binary_q <= 1'b0;
      loaded_q <= 1'b0;
      key_in_slot_q <= 1'b0;
      cofactored_q <= 1'b0;
      operand_addr_q <= '0;
      curve_addr_q <= '0;
    end else begin
      if (hit_abort) begin
        abort_q <= 1'b1;
      end
      if (hit_discard) begin
        discard_q <= 1'b1;
      end

      unique case (state_q)
        FrIdle: begin
          if (grant_valid_i) begin
            state_q <= FrRingCheck;
            cfg_q <= grant_cfg_i;
            window_q <= windows_i[grant_cfg_i.context_id];
            job_q <= '0;
            job_q.ring <= grant_ring_i;
            job_q.index <= grant_head_i;
            job_q.context_id <= grant_cfg_i.context_id;
            job_q.status <= StatusOk;
            abort_q <= 1'b0;
            discard_q <= 1'b0;
            claimed_q <= 1'b0;
          end
        end

        FrRingCheck: begin
          state_q <= (ring_inside && queue_inside && !abort_q && !discard_q) ? FrDescCmd : FrIdle;
        end

        FrDescCmd: begin
          if (rd_cmd_ready_i) begin
            state_q <= FrDescData;
            desc_count_q <= '0;
            data_error_q <= 1'b0;
            data_bounds_q <= 1'b0;
          end
        end

        FrDescData: begin
          if (data_beat) begin
            desc_q[desc_count_q] <= rd_data_i.data;
            desc_count_q <= desc_count_q + 1'b1;
            if (rd_data_i.error && !data_error_q) begin
              data_error_addr_q <= rd_data_i.error_addr;
            end
            data_error_q  <= data_error_q || rd_data_i.error;
            data_bounds_q <= data_bounds_q || rd_data_i.bounds;
          end
          if (data_last) begin
            state_q <= FrDecode;
            // Recheck failures get BOUNDS, bus errors BUS_ERROR with TAG 0
            if (data_error_q || rd_data_i.error) begin
              job_q.status   <= (data_bounds_q || rd_data_i.bounds) ? StatusBounds : StatusBusError;
              job_q.err_addr <= error_addr;
            end
          end
        end

        FrDecode: begin
          job_q.op <= opcode;
          job_q.curve <= curve_id_e'(curve_code);
          job_q.uses_slot <= slot_named;
          job_q.writer <= op_writer;
          job_q.slot <= slot;
          job_q.usage <= flags[2:1];
          job_q.result_addr <= result_addr;
          job_q.words_p <= curve_loaded ? '0 : rom_words_p_i;
          job_q.words_n <= curve_loaded ? '0 : rom_words_n_i;
          job_q.digest_words <= op_sign_verify ? digest_words : '0;
          key_in_slot_q <= flags[0];
          cofactored_q <= flags[3];
          loaded_q <= curve_loaded && opcode != OpNop;
          curve_binary_q <= curve_code == CurveB233 || curve_code == CurveB283;
          operand_addr_q <= operand_addr;
          curve_addr_q <= curve_addr;
          if (job_q.status == StatusOk) begin
            job_q.tag <= desc_q[1][31:0];
          end
          if (stopped) begin
            state_q <= FrFinish;
          end else if (fields_bad) begin
            job_q.status <= StatusBadDescriptor;
            state_q <= FrFinish;
          end else if (key_policy_bad) begin
            job_q.status <= StatusKeyPolicy;
            state_q <= FrFinish;
          end else if (opcode == OpNop) begin
            state_q <= FrFinish;
          end else if (curve_loaded) begin
            state_q <= FrHeaderCmd;
          end else begin
            state_q <= FrRange;
          end
        end

        // A read command, once offered, is issued and drained whatever happens to the job,
        // so no beat of it can be taken for the next command
        FrHeaderCmd: begin
          if (!header_inside) begin
            job_q.status <= StatusBounds;
            job_q.err_addr <= curve_addr_q;
            state_q <= FrFinish;
          end else if (rd_cmd_ready_i) begin
            state_q <= FrHeaderData;
          end
        end

        FrHeaderData: begin
          if (data_beat) begin
            state_q <= FrRange;
            if (rd_data_i.error) begin
              job_q.status   <= rd_data_i.bounds ? StatusBounds : StatusBusError;
              job_q.err_addr <= rd_data_i.error_addr;
            end else if (header_bad) begin
              job_q.status <= StatusCurveInvalid;
            end else if (header_form_bad) begin
              job_q.status <= StatusBadDescriptor;
            end
            job_q.words_p  <= header_wp;
            job_q.words_n  <= header_wn;
            curve_binary_q <= header_binary;
          end
        end

        FrRange: begin
          state_q <= stopped ? FrFinish : FrClaim;
        end

        FrClaim: begin
          if (stopped) begin
            state_q <= FrFinish;
          end else if (!table_inside) begin
            job_q.status <= StatusBounds;
            job_q.err_addr <= curve_addr_q;
            state_q <= FrFinish;
          end else if (!operand_inside) begin
            job_q.status <= StatusBounds;
            job_q.err_addr <= operand_addr_q;
            state_q <= FrFinish;
          end else if (!result_inside) begin
            job_q.status <= StatusBounds;
            job_q.err_addr <= job_q.result_addr;
            state_q <= FrFinish;
          end else if (bank_found) begin
            claimed_q <= 1'b1;
            core_q <= bank_core;
            bank_q <= bank_index;
            state_q <= FrJobWord;
          end
        end

        FrJobWord: begin
          if (stage_ready_i) begin
            count_q <= '0;
            data_error_q <= 1'b0;
            data_bounds_q <= 1'b0;
            if (abort_q || discard_q) begin
              state_q <= FrFinish;
            end else begin
              state_q <= loaded_q ? FrTableCmd : FrCurveRom;
            end
          end
        end

        FrCurveRom: begin
          if (abort_q || discard_q) begin
            state_q <= FrFinish;
          end else if (rom_take) begin
            count_q <= count_q + 1'b1;
            if (dma_words_t'(count_q) + 1'b1 == rom_length) begin
              count_q <= '0;
              state_q <= operand_words == '0 ? FrFinish : FrOperandCmd;
            end
          end
        end

        FrTableCmd, FrOperandCmd: begin
          if (rd_cmd_ready_i) begin
            state_q <= state_q == FrTableCmd ? FrTableData : FrOperandData;
          end
        end

        FrTableData, FrOperandData: begin
          if (data_beat) begin
            count_q <= count_q + 1'b1;
            if (rd_data_i.error && !data_error_q) begin
              data_error_addr_q <= rd_data_i.error_addr;
            end
            data_error_q  <= data_error_q || rd_data_i.error;
            data_bounds_q <= data_bounds_q || rd_data_i.bounds;
          end
          if (data_last) begin
            count_q <= '0;
            if (data_error_q || rd_data_i.error) begin
              job_q.status <= (data_bounds_q || rd_data_i.bounds) ? StatusBounds : StatusBusError;
              job_q.err_addr <= error_addr;
              state_q <= FrFinish;
            end else if (state_q == FrTableData && operand_words != '0 && !abort_q &&
                         !discard_q && !hit_abort && !hit_discard) begin
              state_q <= FrOperandCmd;
            end else begin
              state_q <= FrFinish;
            end
          end
        end

        FrFinish: begin
          if (claimed_q || early_ready_i) begin
            state_q <= FrIdle;
          end
        end

        default: state_q <= FrIdle;
      endcase
    end
  end

  // Tags, ring pointers and priorities are not needed here
  logic unused_inputs;

  assign unused_inputs = ^{rd_data_i.tag, cfg_q.ring_priority, cfg_q.weight, cfg_q.enable,
                           cfg_q.tail, cfg_q.cq_head};

  // Beats still owed by the bus manager. A command stopped by its window ends early with one
  // bounds beat, which settles whatever the command still owed.
  logic [DmaWordsBits+1:0] beats_owed_q;
  logic [DmaWordsBits+1:0] beats_issued;

  assign beats_issued = (rd_cmd_valid_o && rd_cmd_ready_i) ? (DmaWordsBits + 2)'(rd_cmd_o.words) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats_owed_q <= '0;
    end else if (data_last && rd_data_i.bounds) begin
      beats_owed_q <= beats_issued;
    end else begin
      beats_owed_q <= beats_owed_q + beats_issued - (DmaWordsBits + 2)'(data_beat);
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == FrIdle |-> beats_owed_q == '0)
  else $error("front end idle with read beats still owed");
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_cmd_valid_o && !rd_cmd_ready_i |=> rd_cmd_valid_o && $stable(
      rd_cmd_o
  ))
  else $error("read command changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) claim_o |-> bank_open_i[bank_core][bank_index])
  else $error("claim of a bank that is not open");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(staged_o && early_valid_o))
  else $error("job left through both ports");
`endif

endmodule
