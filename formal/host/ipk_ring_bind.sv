// Ring pointer checks on ipk_sched's ports, bound into the top-level test build
module ipk_ring_bind
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type ring_cfg_t = ipk_pkg::ring_cfg_t,
    parameter type ring_state_t = ipk_pkg::ring_state_t,
    parameter type cmd_t = dma_cmd_t
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input ring_cfg_t   [Cfg.num_rings-1:0] ring_cfg_i,
    input ring_state_t [Cfg.num_rings-1:0] ring_state_o,
    input logic        [Cfg.num_rings-1:0] ring_reset_done_o,
    input logic        [Cfg.num_rings-1:0] ring_irq_o,
    input logic                            rd_cmd_valid_o,
    input logic                            rd_cmd_ready_i,
    input cmd_t                            rd_cmd_o,
    input logic                            wr_cmd_valid_o,
    input logic                            wr_cmd_ready_i,
    input cmd_t                            wr_cmd_o
);

`ifndef SYNTHESIS
  localparam int unsigned NumRings = Cfg.num_rings;
  localparam int unsigned DescWords = 8;
  localparam int unsigned RecordWords = 2;
  localparam int unsigned CountBits = 16;

  typedef logic [CountBits-1:0] count_t;

  function automatic ring_index_t index_mask(logic [RingSizeBits-1:0] size);
    return ring_index_t'((1 << size) - 1);
  endfunction

  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring
    ring_cfg_t cfg;
    ring_state_t state;
    ring_index_t mask;
    logic desc_fetch;
    logic record_write;
    logic head_moved;
    logic cq_tail_moved;
    logic head_shrunk;
    logic cq_tail_shrunk;

    assign cfg = ring_cfg_i[ring];
    assign state = ring_state_o[ring];
    assign mask = index_mask(cfg.size);

    // Descriptor read at the head, and record write at the queue tail
    assign desc_fetch = rd_cmd_valid_o && rd_cmd_ready_i &&
        rd_cmd_o.words == DmaWordsBits'(DescWords) && rd_cmd_o.context_id == cfg.context_id &&
        rd_cmd_o.addr == cfg.ring_base + axi_addr_t'({state.head, 6'b0});
    assign record_write = wr_cmd_valid_o && wr_cmd_ready_i &&
        wr_cmd_o.words == DmaWordsBits'(RecordWords) && wr_cmd_o.context_id == cfg.context_id &&
        wr_cmd_o.addr == cfg.cq_base + axi_addr_t'({state.cq_tail, 4'b0});

    // History since reset or the last ring reset. Every check below compares this cycle's
    // ports with these flops only, because a first version whose |=> checks read combinational
    // wires of this module fired on a correct fetch in Verilator.
    ring_index_t mask_q;
    ring_state_t state_q;
    logic fetch_q;
    logic running_q;
    logic record_issued_q;
    logic error_seen_q;
    count_t fetched_q;
    count_t records_q;

    // A ring made smaller takes its pointers modulo the new size, which is no fetch or record
    assign head_shrunk = !fetch_q && (state_q.head & ~mask_q) != '0 &&
        state.head == (state_q.head & mask_q);
    assign cq_tail_shrunk = !ring_irq_o[ring] && (state_q.cq_tail & ~mask_q) != '0 &&
        state.cq_tail == (state_q.cq_tail & mask_q);
    assign head_moved = state.head != state_q.head && !head_shrunk;
    assign cq_tail_moved = state.cq_tail != state_q.cq_tail && !cq_tail_shrunk;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '0;
        state_q <= '0;
        fetch_q <= 1'b0;
        running_q <= 1'b0;
        record_issued_q <= 1'b0;
        error_seen_q <= 1'b0;
        fetched_q <= '0;
        records_q <= '0;
      end else begin
        mask_q <= mask;
        state_q <= state;
        fetch_q <= desc_fetch;
        running_q <= 1'b1;
        if (ring_reset_done_o[ring]) begin
          record_issued_q <= record_write;
          error_seen_q <= 1'b0;
          fetched_q <= '0;
          records_q <= '0;
        end else begin
          if (record_write) begin
            record_issued_q <= 1'b1;
          end else if (cq_tail_moved) begin
            record_issued_q <= 1'b0;
          end
          if (state.error) begin
            error_seen_q <= 1'b1;
          end
          fetched_q <= fetched_q + count_t'(head_moved);
          records_q <= records_q + count_t'(cq_tail_moved);
        end
      end
    end

    // Fetch: one step per descriptor read, never at the tail
    assert property (@(posedge clk_i) disable iff (!rst_ni) !desc_fetch || state.head != cfg.tail)
    else $error("ring %0d fetched at its tail %0d", ring, cfg.tail);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !running_q || !head_moved || ring_reset_done_o[ring] ||
                     (fetch_q && state.head == ((state_q.head + 1'b1) & mask_q)))
    else
      $error(
          "ring %0d head moved from %0d to %0d, descriptor read %0d",
          ring,
          state_q.head,
          state.head,
          fetch_q
      );
    assert property (@(posedge clk_i) disable iff (!rst_ni) !running_q || !fetch_q || head_moved)
    else $error("ring %0d head stayed at %0d after a descriptor read", ring, state.head);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(cfg.enable || state.busy) ||
                     ((state.head | cfg.tail | state.cq_tail | cfg.cq_head) & ~mask) == '0)
    else $error("ring %0d pointer outside its ring", ring);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !running_q || !(head_shrunk || cq_tail_shrunk) || !(state_q.busy || state_q.resetting))
    else $error("ring %0d pointers reduced while busy", ring);

    // Completion: one step per record written, never more records than fetches
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !running_q || !cq_tail_moved || ring_reset_done_o[ring] ||
                     (record_issued_q && ring_irq_o[ring] &&
                      state.cq_tail == ((state_q.cq_tail + 1'b1) & mask_q)))
    else $error("ring %0d queue tail moved without its record", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni) records_q <= fetched_q)
    else $error("ring %0d wrote more records than it fetched", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state.busy || state_q.busy || state.resetting || state.error || error_seen_q ||
                     ring_reset_done_o[ring] ||
                     records_q == fetched_q)
    else $error("ring %0d idle with %0d fetched and %0d records", ring, fetched_q, records_q);
  end
`endif

endmodule

bind ipk_sched ipk_ring_bind #(
    .Cfg         (Cfg),
    .ring_cfg_t  (ring_cfg_t),
    .ring_state_t(ring_state_t),
    .cmd_t       (cmd_t)
) u_ring_bind (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .ring_cfg_i       (ring_cfg_i),
    .ring_state_o     (ring_state_o),
    .ring_reset_done_o(ring_reset_done_o),
    .ring_irq_o       (ring_irq_o),
    .rd_cmd_valid_o   (rd_cmd_valid_o),
    .rd_cmd_ready_i   (rd_cmd_ready_i),
    .rd_cmd_o         (rd_cmd_o),
    .wr_cmd_valid_o   (wr_cmd_valid_o),
    .wr_cmd_ready_i   (wr_cmd_ready_i),
    .wr_cmd_o         (wr_cmd_o)
);
