// Ring state of the scheduler: fetch head, completion tail and phase, jobs outstanding, and
// the abort, reset and error states of each ring. An abort or a ring reset waits until the
// ring has no job outstanding and the front end has left it, then the reset clears the ring.
module ipk_sched_ring
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type ring_cfg_t = ipk_pkg::ring_cfg_t,
    parameter type ring_state_t = ipk_pkg::ring_state_t,
    parameter int unsigned OutstandingBits = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  ring_cfg_t   [Cfg.num_rings-1:0] ring_cfg_i,
    input  logic        [Cfg.num_rings-1:0] ring_abort_i,
    input  logic        [Cfg.num_rings-1:0] ring_reset_i,
    output ring_state_t [Cfg.num_rings-1:0] ring_state_o,
    output logic        [Cfg.num_rings-1:0] ring_irq_o,
    output logic        [Cfg.num_rings-1:0] ring_reset_done_o,
    // Front end
    input  logic                            front_busy_i,
    input  ring_id_t                        front_ring_i,
    input  logic                            front_fetch_i,
    input  logic                            front_ring_fail_i,
    // Completion writer
    input  logic                            comp_retire_i,
    input  ring_id_t                        comp_retire_ring_i,
    input  logic                            comp_record_done_i,
    input  logic                            comp_ring_error_i,
    input  ring_id_t                        comp_ring_i,
    // State seen by fetch and the job table
    output ring_index_t [Cfg.num_rings-1:0] head_o,
    output logic        [Cfg.num_rings-1:0] phase_o,
    output ring_index_t [Cfg.num_rings-1:0] cq_tail_o,
    output logic        [Cfg.num_rings-1:0] blocked_o,
    output logic        [Cfg.num_rings-1:0] abort_event_o,
    output logic        [Cfg.num_rings-1:0] discard_event_o,
    output logic                            outstanding_any_o
);

  localparam int unsigned NumRings = Cfg.num_rings;

  typedef logic [OutstandingBits-1:0] outstanding_t;

  ring_index_t [NumRings-1:0] head_q;
  ring_index_t [NumRings-1:0] cq_tail_q;
  logic [NumRings-1:0] phase_q;
  outstanding_t [NumRings-1:0] outstanding_q;
  logic [NumRings-1:0] aborting_q;
  logic [NumRings-1:0] resetting_q;
  logic [NumRings-1:0] error_q;
  logic [NumRings-1:0][ErrCauseBits-1:0] err_cause_q;
  logic [NumRings-1:0] abort_event;
  logic [NumRings-1:0] discard_event;
  logic [NumRings-1:0] ring_mask_match;

  function automatic ring_index_t index_mask(logic [RingSizeBits-1:0] size);
    return ring_index_t'((1 << size) - 1);
  endfunction

  // Ring events
  always_comb begin
    abort_event   = '0;
    discard_event = '0;
    for (int ring = 0; ring < NumRings; ring++) begin
      if (ring_abort_i[ring] && !error_q[ring] && !resetting_q[ring]) begin
        abort_event[ring] = 1'b1;
      end
      if (ring_reset_i[ring] && !resetting_q[ring]) begin
        discard_event[ring] = 1'b1;
      end
      ring_mask_match[ring] = (front_ring_fail_i && front_ring_i == ring_id_t'(ring)) ||
          (comp_ring_error_i && comp_ring_i == ring_id_t'(ring));
      if (ring_mask_match[ring]) begin
        discard_event[ring] = 1'b1;
      end
    end
  end

  logic [NumRings-1:0] ring_quiet;

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_quiet[ring] = outstanding_q[ring] == '0 &&
          !(front_busy_i && front_ring_i == ring_id_t'(ring));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      cq_tail_q <= '0;
      phase_q <= '1;
      outstanding_q <= '0;
      aborting_q <= '0;
      resetting_q <= '0;
      error_q <= '0;
      err_cause_q <= '0;
      ring_irq_o <= '0;
      ring_reset_done_o <= '0;
    end else begin
      ring_irq_o <= '0;
      ring_reset_done_o <= '0;
      for (int ring = 0; ring < NumRings; ring++) begin
        outstanding_t count;
        count = outstanding_q[ring];
        // A ring made smaller while idle takes its pointers modulo the new size
        if (front_fetch_i && front_ring_i == ring_id_t'(ring)) begin
          head_q[ring] <= (head_q[ring] + 1'b1) & index_mask(ring_cfg_i[ring].size);
          count = count + 1'b1;
        end else begin
          head_q[ring] <= head_q[ring] & index_mask(ring_cfg_i[ring].size);
        end
        if (comp_retire_i && comp_retire_ring_i == ring_id_t'(ring)) begin
          count = count - 1'b1;
        end
        outstanding_q[ring] <= count;

        if (comp_record_done_i && comp_ring_i == ring_id_t'(ring)) begin
          cq_tail_q[ring] <= (cq_tail_q[ring] + 1'b1) & index_mask(ring_cfg_i[ring].size);
          if (((cq_tail_q[ring] + 1'b1) & index_mask(ring_cfg_i[ring].size)) == '0) begin
            phase_q[ring] <= !phase_q[ring];
          end
          ring_irq_o[ring] <= 1'b1;
        end else begin
          cq_tail_q[ring] <= cq_tail_q[ring] & index_mask(ring_cfg_i[ring].size);
        end

        if (abort_event[ring] && !ring_quiet[ring]) begin
          aborting_q[ring] <= 1'b1;
        end else if (aborting_q[ring] && ring_quiet[ring]) begin
          aborting_q[ring] <= 1'b0;
        end

        if (front_ring_fail_i && front_ring_i == ring_id_t'(ring)) begin
          error_q[ring] <= 1'b1;
          err_cause_q[ring] <= ErrCauseBits'(1);
          ring_irq_o[ring] <= 1'b1;
        end
        if (comp_ring_error_i && comp_ring_i == ring_id_t'(ring)) begin
          error_q[ring] <= 1'b1;
          err_cause_q[ring] <= ErrCauseBits'(2);
          ring_irq_o[ring] <= 1'b1;
        end

        if (ring_reset_i[ring] && !resetting_q[ring]) begin
          resetting_q[ring] <= 1'b1;
        end else if (resetting_q[ring] && ring_quiet[ring] && count == '0) begin
          resetting_q[ring] <= 1'b0;
          aborting_q[ring] <= 1'b0;
          error_q[ring] <= 1'b0;
          err_cause_q[ring] <= '0;
          head_q[ring] <= '0;
          cq_tail_q[ring] <= '0;
          phase_q[ring] <= 1'b1;
          ring_reset_done_o[ring] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int ring = 0; ring < NumRings; ring++) begin
      ring_state_o[ring] = '0;
      ring_state_o[ring].head = head_q[ring];
      ring_state_o[ring].cq_tail = cq_tail_q[ring];
      ring_state_o[ring].busy = outstanding_q[ring] != '0;
      ring_state_o[ring].aborting = aborting_q[ring];
      ring_state_o[ring].resetting = resetting_q[ring] || ring_reset_done_o[ring];
      ring_state_o[ring].error = error_q[ring];
      ring_state_o[ring].err_cause = err_cause_q[ring];
    end
  end

  assign head_o = head_q;
  assign phase_o = phase_q;
  assign cq_tail_o = cq_tail_q;
  // The register block clears ENABLE and RING_TAIL on the done pulse, so the reset is shown and
  // the ring held for that cycle too, and both ends of the reset fall on one edge
  assign blocked_o = error_q | resetting_q | ring_reset_done_o | aborting_q;
  assign abort_event_o = abort_event;
  assign discard_event_o = discard_event;
  assign outstanding_any_o = outstanding_q != '0;

`ifndef SYNTHESIS
  for (genvar ring = 0; ring < NumRings; ring++) begin : g_ring_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(comp_retire_i && comp_retire_ring_i == ring &&
                                                              outstanding_q[ring] == '0))
    else $error("job retired on a ring with nothing outstanding");

    // The register block clears ENABLE and RING_TAIL only at the end of the done cycle, so the
    // ring stays held through it and is not granted at its end
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_reset_done_o[ring] |->
                     ring_state_o[ring].resetting && blocked_o[ring] &&
                     !(front_fetch_i && front_ring_i == ring_id_t'(ring)))
    else $error("ring %0d out of reset or fetched in the cycle its reset ends", ring);
    assert property (@(posedge clk_i) disable iff (!rst_ni) ring_reset_done_o[ring] |=>
                     !(front_busy_i && front_ring_i == ring_id_t'(ring)))
    else $error("ring %0d granted in the cycle its reset ends", ring);
  end
`endif

endmodule
