// Cover points of the scheduler: rings, and abort and zeroize against the job table
module ipk_sched_cover
  import ipk_pkg::*;
#(
    parameter int unsigned NumRings   = 16,
    parameter int unsigned NumEntries = 8
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input ring_cfg_t   [  NumRings-1:0]      ring_cfg_i,
    input ring_index_t [  NumRings-1:0]      head_q,
    input logic        [  NumRings-1:0]      abort_event,
    input logic        [NumEntries-1:0]      abort_hit,
    input logic        [NumEntries-1:0]      zeroize_hit,
    input logic        [NumEntries-1:0][2:0] entry_state_q,
    input logic                              front_busy,
    input ring_id_t                          front_ring
);

  // Entry states of the job table, as in ipk_sched
  localparam logic [2:0] EntryStaging = 3'd1;
  localparam logic [2:0] EntryStaged = 3'd2;
  localparam logic [2:0] EntryDispatched = 3'd3;
  localparam logic [2:0] EntryDone = 3'd4;
  localparam logic [2:0] EntryWriting = 3'd5;

  logic ring_full;
  logic ring_empty;
  logic queue_full;
  logic abort_idle_ring;
  logic abort_fetching;
  logic abort_staging;
  logic abort_staged;
  logic abort_dispatched;
  logic abort_done;
  logic abort_writing;
  logic zeroize_staging;
  logic zeroize_staged;
  logic zeroize_dispatched;
  logic zeroize_done;
  logic zeroize_writing;

  always_comb begin
    ring_full = 1'b0;
    ring_empty = 1'b0;
    queue_full = 1'b0;
    abort_idle_ring = 1'b0;
    for (int ring = 0; ring < NumRings; ring++) begin
      automatic ring_index_t mask = ring_index_t'((1 << ring_cfg_i[ring].size) - 1);
      if (ring_cfg_i[ring].enable) begin
        ring_full |= ((ring_cfg_i[ring].tail - head_q[ring]) & mask) == mask;
        ring_empty |= ring_cfg_i[ring].tail == head_q[ring];
        queue_full |= ((head_q[ring] + 1'b1) & mask) == ring_cfg_i[ring].cq_head &&
            head_q[ring] != ring_cfg_i[ring].tail;
      end
      abort_idle_ring |= abort_event[ring] && ring_cfg_i[ring].tail == head_q[ring] &&
          !(front_busy && front_ring == ring_id_t'(ring));
    end
    abort_fetching = front_busy && abort_event[front_ring];
    abort_staging = 1'b0;
    abort_staged = 1'b0;
    abort_dispatched = 1'b0;
    abort_done = 1'b0;
    abort_writing = 1'b0;
    zeroize_staging = 1'b0;
    zeroize_staged = 1'b0;
    zeroize_dispatched = 1'b0;
    zeroize_done = 1'b0;
    zeroize_writing = 1'b0;
    for (int entry = 0; entry < NumEntries; entry++) begin
      abort_staging |= abort_hit[entry] && entry_state_q[entry] == EntryStaging;
      abort_staged |= abort_hit[entry] && entry_state_q[entry] == EntryStaged;
      abort_dispatched |= abort_hit[entry] && entry_state_q[entry] == EntryDispatched;
      abort_done |= abort_hit[entry] && entry_state_q[entry] == EntryDone;
      abort_writing |= abort_hit[entry] && entry_state_q[entry] == EntryWriting;
      zeroize_staging |= zeroize_hit[entry] && entry_state_q[entry] == EntryStaging;
      zeroize_staged |= zeroize_hit[entry] && entry_state_q[entry] == EntryStaged;
      zeroize_dispatched |= zeroize_hit[entry] && entry_state_q[entry] == EntryDispatched;
      zeroize_done |= zeroize_hit[entry] && entry_state_q[entry] == EntryDone;
      zeroize_writing |= zeroize_hit[entry] && entry_state_q[entry] == EntryWriting;
    end
  end

  // Ring occupancy
  ring_full_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_full);
  ring_empty_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ring_empty);
  queue_full_seen :
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_full);

  // Ring abort against the job table
  abort_ring_idle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_idle_ring);
  abort_fetch :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_fetching);
  abort_entry_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_staging);
  abort_entry_staged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_staged);
  abort_entry_dispatched :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_dispatched);
  abort_entry_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_done);
  abort_entry_writing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_writing);

  // Key zeroize against the job table
  zeroize_entry_staging :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_staging);
  zeroize_entry_staged :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_staged);
  zeroize_entry_dispatched :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_dispatched);
  zeroize_entry_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_done);
  zeroize_entry_writing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) zeroize_writing);

endmodule

bind ipk_sched ipk_sched_cover #(
    .NumRings  (NumRings),
    .NumEntries(NumEntries)
) u_sched_cover (.*);
