// Field ALU of one core. Operands arrive as 256-bit chunk beats, chunk 0
// first, and every operation writes its per-chunk results into two work
// buffers with a carry or borrow register between chunks. The result beats
// start in the cycle after the last operand beat and are read from the work
// buffers, or from the squarer's second stage, one chunk a cycle, so every
// latency depends on the chunk count only. Masked selects combine the two
// shares only at the multiplexer select.
module ipk_alu
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type req_t = alu_req_t,
    parameter type rsp_t = alu_rsp_t,
    parameter type cfg_t = cfg_wr_t
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       cfg_valid_i,
    input  cfg_t       cfg_i,
    output logic       cfg_busy_o,
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  req_t       req_i,
    output logic       rsp_valid_o,
    output rsp_t       rsp_o,
    output logic       flags_valid_o,
    output alu_flags_t flags_o,
    input  logic       zeroize_i
);

  localparam int unsigned Bits = Cfg.max_words * WordBits;
  localparam int unsigned Chunks = (Cfg.max_words + ChunkWords - 1) / ChunkWords;
  localparam int unsigned PaddedBits = Chunks * ChunkBits;
  localparam int unsigned RemainBits = 3;

  typedef logic [Bits-1:0] value_t;

  function automatic chunk_t chunk_of(value_t value, chunk_index_t index);
    logic [PaddedBits-1:0] padded;
    chunk_t result;
    padded = PaddedBits'(value);
    result = '0;
    for (int c = 0; c < Chunks; c++) begin
      if (index == chunk_index_t'(c)) begin
        result = padded[c*ChunkBits+:ChunkBits];
      end
    end
    return result;
  endfunction

  // Curve set-up
  value_t mod_p;
  value_t mod_n;
  chunk_index_t chunks_p;
  chunk_index_t chunks_n;
  chunk_index_t chunks_min;
  logic binary_field;
  logic fast_binary;
  logic configured;
  value_t low_mask;
  degree_t shift[4];
  degree_t term_degree[4];
  logic [3:0] term_enable;

  ipk_alu_setup #(
      .Cfg  (Cfg),
      .cfg_t(cfg_t)
  ) u_setup (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cfg_valid_i  (cfg_valid_i),
      .cfg_i        (cfg_i),
      .busy_o       (cfg_busy_o),
      .configured_o (configured),
      .mod_p_o      (mod_p),
      .mod_n_o      (mod_n),
      .chunks_p_o   (chunks_p),
      .chunks_n_o   (chunks_n),
      .chunks_min_o (chunks_min),
      .binary_o     (binary_field),
      .fast_binary_o(fast_binary),
      .low_mask_o   (low_mask),
      .shift_o      (shift),
      .term_degree_o(term_degree),
      .term_enable_o(term_enable)
  );

  // Beat tracking
  chunk_index_t in_chunk;
  chunk_index_t req_chunks;
  logic [RemainBits-1:0] out_remaining;
  logic first_beat;
  logic last_beat;
  logic accept;
  logic accept_last;

  assign req_chunks = (req_i.mod_sel == ModOrder) ? chunks_n : chunks_p;
  assign first_beat = (in_chunk == '0);
  assign last_beat = (in_chunk == req_chunks - 1'b1);

  // A new operation may start once the previous results end before its own
  // results begin. The bound uses the smaller chunk count so that ready never
  // looks at the request.
  assign req_ready_o = configured && !cfg_busy_o && !zeroize_i
      && (!first_beat || (out_remaining <= RemainBits'(chunks_min)));
  assign accept = req_valid_i && req_ready_o;
  assign accept_last = accept && last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_chunk <= '0;
    end else if (zeroize_i) begin
      in_chunk <= '0;
    end else if (accept) begin
      in_chunk <= last_beat ? '0 : in_chunk + 1'b1;
    end
  end

  // Operation decode
  logic op_modular;
  logic op_subtract;
  logic op_cmp;
  logic op_square;
  logic op_swap;

  assign op_modular = (req_i.op inside {AluAdd, AluSub, AluDouble})
      && !(binary_field && req_i.mod_sel == ModField);
  assign op_subtract = (req_i.op inside {AluSub, AluCmp});
  assign op_cmp = (req_i.op == AluCmp);
  assign op_square = (req_i.op == AluSquare);
  assign op_swap = (req_i.op == AluSwap);

  // Chunk arithmetic: primary = a + b, a - b or a + a, then secondary =
  // primary - m after an addition or primary + m after a subtraction
  logic carry_primary_q;
  logic carry_secondary_q;
  chunk_t modulus;
  chunk_t operand_b;
  chunk_t modulus_operand;
  logic carry_in_primary;
  logic carry_in_secondary;
  logic [ChunkBits:0] primary;
  logic [ChunkBits:0] secondary;
  logic choose_secondary;

  assign modulus = chunk_of((req_i.mod_sel == ModOrder) ? mod_n : mod_p, in_chunk);

  always_comb begin
    unique case (req_i.op)
      AluDouble: operand_b = req_i.a;
      AluSub, AluCmp: operand_b = ~req_i.b;
      default: operand_b = req_i.b;
    endcase
  end

  assign modulus_operand = op_subtract ? modulus : ~modulus;
  assign carry_in_primary = first_beat ? op_subtract : carry_primary_q;
  assign carry_in_secondary = first_beat ? !op_subtract : carry_secondary_q;
  assign primary = {1'b0, req_i.a} + {1'b0, operand_b} + (ChunkBits + 1)'(carry_in_primary);
  assign secondary = {1'b0, primary[ChunkBits-1:0]} + {1'b0, modulus_operand}
      + (ChunkBits + 1)'(carry_in_secondary);

  // Keep primary - m when the sum reached m, and primary + m after a borrow
  assign choose_secondary = op_modular
      && (op_subtract ? !primary[ChunkBits] : (primary[ChunkBits] || secondary[ChunkBits]));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      carry_primary_q   <= 1'b0;
      carry_secondary_q <= 1'b0;
    end else if (zeroize_i) begin
      carry_primary_q   <= 1'b0;
      carry_secondary_q <= 1'b0;
    end else if (accept) begin
      carry_primary_q   <= primary[ChunkBits];
      carry_secondary_q <= secondary[ChunkBits];
    end
  end

  // Masked select. The shares meet only at these multiplexer selects, and
  // both buffers are written for either value.
  chunk_t pick_b;
  chunk_t pick_a;

  assign pick_b = (req_i.share0 ^ req_i.share1) ? req_i.b : req_i.a;
  assign pick_a = (req_i.share0 ^ req_i.share1) ? req_i.a : req_i.b;

  // Work buffer inputs
  chunk_t work0_next;
  chunk_t work1_next;
  logic   work0_write;
  logic   work1_write;

  always_comb begin
    work0_next = req_i.a;
    work1_next = secondary[ChunkBits-1:0];
    unique case (req_i.op)
      AluAdd, AluSub: work0_next = op_modular ? primary[ChunkBits-1:0] : req_i.a ^ req_i.b;
      AluDouble: work0_next = op_modular ? primary[ChunkBits-1:0] : '0;
      AluXor: work0_next = req_i.a ^ req_i.b;
      AluSelect, AluSwap: begin
        work0_next = pick_b;
        work1_next = pick_a;
      end
      default: work0_next = req_i.a;
    endcase
  end

  assign work0_write = accept && !op_cmp;
  assign work1_write = accept && (op_modular || req_i.op inside {AluSelect, AluSwap});

  value_t work0;
  value_t work1;

  for (genvar c = 0; c < Chunks; c++) begin : g_work
    localparam int unsigned Width = (Bits - c * ChunkBits < ChunkBits) ? Bits - c * ChunkBits : ChunkBits;

    logic [Width-1:0] work0_q;
    logic [Width-1:0] work1_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        work0_q <= '0;
        work1_q <= '0;
      end else if (zeroize_i) begin
        work0_q <= '0;
        work1_q <= '0;
      end else begin
        if (work0_write && in_chunk == chunk_index_t'(c)) begin
          work0_q <= work0_next[Width-1:0];
        end
        if (work1_write && in_chunk == chunk_index_t'(c)) begin
          work1_q <= work1_next[Width-1:0];
        end
      end
    end

    assign work0[c*ChunkBits+:Width] = work0_q;
    assign work1[c*ChunkBits+:Width] = work1_q;
  end

  // Squarer operand: earlier chunks from work0, the last from the beat
  value_t square_operand;
  value_t square;

  for (genvar c = 0; c < Chunks; c++) begin : g_square_operand
    localparam int unsigned Width = (Bits - c * ChunkBits < ChunkBits) ? Bits - c * ChunkBits : ChunkBits;

    always_comb begin
      if (chunk_index_t'(c) < in_chunk) begin
        square_operand[c*ChunkBits+:Width] = work0[c*ChunkBits+:Width];
      end else if (chunk_index_t'(c) == in_chunk) begin
        square_operand[c*ChunkBits+:Width] = req_i.a[Width-1:0];
      end else begin
        square_operand[c*ChunkBits+:Width] = '0;
      end
    end
  end

  ipk_alu_squarer #(
      .Cfg(Cfg)
  ) u_squarer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .zeroize_i    (zeroize_i),
      .load_i       (accept_last && op_square),
      .operand_i    (square_operand),
      .low_mask_i   (low_mask),
      .shift_i      (shift),
      .term_degree_i(term_degree),
      .term_enable_i(term_enable),
      .square_o     (square)
  );

  // Compare flags
  logic equal_run;
  logic zero_run;
  logic chunk_equal;
  logic chunk_zero;

  assign chunk_equal = (req_i.a == req_i.b);
  assign chunk_zero  = (req_i.a == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      equal_run <= 1'b0;
      zero_run <= 1'b0;
      flags_valid_o <= 1'b0;
      flags_o <= '0;
    end else if (zeroize_i) begin
      equal_run <= 1'b0;
      zero_run <= 1'b0;
      flags_valid_o <= 1'b0;
      flags_o <= '0;
    end else begin
      flags_valid_o <= accept_last && op_cmp;
      if (accept && op_cmp) begin
        equal_run <= chunk_equal && (first_beat || equal_run);
        zero_run  <= chunk_zero && (first_beat || zero_run);
      end
      if (accept_last && op_cmp) begin
        flags_o.equal  <= chunk_equal && (first_beat || equal_run);
        flags_o.a_zero <= chunk_zero && (first_beat || zero_run);
        flags_o.less   <= !primary[ChunkBits];
      end
    end
  end

  // Result sequencer
  chunk_index_t out_chunk;
  chunk_index_t out_chunks;
  logic out_second;
  logic out_square;
  logic out_use_work1;
  rf_addr_t out_dst;
  rf_addr_t out_dst2;
  logic out_group_end;

  assign out_group_end = (out_chunk == out_chunks - 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_remaining <= '0;
      out_chunk <= '0;
      out_chunks <= '0;
      out_second <= 1'b0;
      out_square <= 1'b0;
      out_use_work1 <= 1'b0;
      out_dst <= '0;
      out_dst2 <= '0;
    end else if (zeroize_i) begin
      out_remaining <= '0;
      out_chunk <= '0;
      out_second <= 1'b0;
      out_square <= 1'b0;
      out_use_work1 <= 1'b0;
    end else if (accept_last && !op_cmp) begin
      out_remaining <= op_swap ? RemainBits'({req_chunks, 1'b0}) : RemainBits'(req_chunks);
      out_chunk <= '0;
      out_chunks <= req_chunks;
      out_second <= 1'b0;
      out_square <= op_square;
      out_use_work1 <= choose_secondary;
      out_dst <= req_i.dst;
      out_dst2 <= req_i.dst2;
    end else if (out_remaining != '0) begin
      out_remaining <= out_remaining - 1'b1;
      out_chunk <= out_group_end ? '0 : out_chunk + 1'b1;
      if (out_group_end) begin
        out_second <= 1'b1;
      end
    end
  end

  // Result beat
  assign rsp_valid_o = (out_remaining != '0);

  always_comb begin
    rsp_o = '0;
    rsp_o.dst = out_second ? out_dst2 : out_dst;
    rsp_o.chunk = out_chunk;
    rsp_o.last = out_group_end;
    if (out_square) begin
      rsp_o.data = chunk_of(square, out_chunk);
    end else if (out_use_work1 || out_second) begin
      rsp_o.data = chunk_of(work1, out_chunk);
    end else begin
      rsp_o.data = chunk_of(work0, out_chunk);
    end
  end

`ifndef SYNTHESIS
  // Operation fields captured at the first beat, for checks only
  alu_op_e first_op;
  mod_sel_e first_mod_sel;
  rf_addr_t first_dst;
  rf_addr_t first_dst2;
  logic [1:0] first_shares;
  logic [RemainBits+1:0] owed_beats;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_op <= AluAdd;
      first_mod_sel <= ModField;
      first_dst <= '0;
      first_dst2 <= '0;
      first_shares <= '0;
    end else if (accept && first_beat) begin
      first_op <= req_i.op;
      first_mod_sel <= req_i.mod_sel;
      first_dst <= req_i.dst;
      first_dst2 <= req_i.dst2;
      first_shares <= {req_i.share1, req_i.share0};
    end
  end

  // Result beats owed for accepted operations
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_beats <= '0;
    end else if (zeroize_i) begin
      owed_beats <= '0;
    end else begin
      owed_beats <= owed_beats - (RemainBits + 2)'(rsp_valid_o)
          + ((accept_last && !op_cmp) ? (RemainBits + 2)'(op_swap ? 2 * req_chunks : req_chunks) : '0);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> owed_beats != '0)
  else $error("result beat without an accepted operation");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flags_valid_o |-> $past(
      accept_last && op_cmp && !zeroize_i
  ))
  else $error("flags without a compare");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   req_valid_i && !req_ready_o && !zeroize_i |=> req_valid_i && $stable(
      req_i
  ))
  else $error("request changed while stalled");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> req_i.chunk == in_chunk && req_i.last == last_beat)
  else $error("operand beat out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && !first_beat |-> req_i.op == first_op && req_i.mod_sel == first_mod_sel
                   && req_i.dst == first_dst && req_i.dst2 == first_dst2
                   && {req_i.share1, req_i.share0} == first_shares)
  else $error("operation fields changed between beats");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept && op_square |-> fast_binary && req_i.mod_sel == ModField)
  else $error("square outside the fast binary field");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept |-> req_i.op inside {AluAdd, AluSub, AluDouble, AluXor, AluSquare, AluMove,
                                               AluSelect, AluSwap, AluCmp})
  else $error("unknown operation");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_valid_i |-> first_beat && out_remaining == '0 && !req_valid_i)
  else $error("curve set-up while an operation is in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid_i, req_ready_o, rsp_valid_o, flags_valid_o, zeroize_i}
  ))
  else $error("unknown ALU control");
`endif

endmodule
