// Window check and burst split of one command stream.
// A command is registered, checked whole against its context's window [base, limit), then
// cut into INCR bursts of at most 16 beats that never cross a 4 KiB page, one burst a cycle.
// Before each burst the rest of the command is checked again against the current window.
// A failed check turns the rest of the command into one burst marked bounds, never issued.
module ipk_dma_split
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type cmd_t = dma_cmd_t,
    parameter type window_t = dma_window_t,
    parameter type burst_t = dma_burst_t
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  window_t [Cfg.num_contexts-1:0] windows_i,
    input  logic                           cmd_valid_i,
    output logic                           cmd_ready_o,
    input  cmd_t                           cmd_i,
    output logic                           burst_valid_o,
    input  logic                           burst_ready_i,
    output burst_t                         burst_o
);

  localparam int unsigned PageWordBits = 9;
  localparam int unsigned BeatBits = $clog2(DmaBurstBeats + 1);

  typedef logic [AxiAddrBits:0] wide_addr_t;

  logic active;
  logic cmd_valid_q;
  cmd_t cmd_q;

  // Command register
  logic load;

  assign cmd_ready_o = active && (!cmd_valid_q || load);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= 1'b0;
      cmd_valid_q <= 1'b0;
      cmd_q <= '0;
    end else begin
      active <= 1'b1;
      if (cmd_ready_o) begin
        cmd_valid_q <= cmd_valid_i;
        if (cmd_valid_i) begin
          cmd_q <= cmd_i;
        end
      end
    end
  end

  // Whole-command check
  window_t cmd_window;
  wide_addr_t cmd_end;
  logic cmd_inside;

  assign cmd_window = windows_i[cmd_q.context_id];
  assign cmd_end = {1'b0, cmd_q.addr} +
      {{(AxiAddrBits - DmaWordsBits - 2) {1'b0}}, cmd_q.words, 3'b000};
  assign cmd_inside = cmd_q.words != '0 && cmd_q.words <= DmaWordsBits'(DmaMaxWords) &&
      cmd_q.addr[2:0] == 3'b000 && cmd_q.addr >= cmd_window.base &&
      cmd_end <= {1'b0, cmd_window.limit};

  // Split state
  logic split_valid;
  axi_addr_t split_addr;
  wide_addr_t split_end;
  logic [DmaWordsBits-1:0] split_remaining;
  logic [DmaTagBits-1:0] split_tag;
  context_id_t split_context;
  logic split_bounds;

  // Recheck of the remaining range, so a window that shrinks stops the command
  window_t window;
  logic rest_inside;
  logic bounds;

  assign window = windows_i[split_context];
  assign rest_inside = split_addr >= window.base && split_end <= {1'b0, window.limit};
  assign bounds = split_bounds || !rest_inside;

  // Burst length
  logic [DmaWordsBits-1:0] beats;
  logic [PageWordBits:0] page_words;
  logic burst_done;

  assign page_words = (PageWordBits + 1)'(1 << PageWordBits) - {1'b0, split_addr[11:3]};

  always_comb begin
    beats = split_remaining;
    if (beats > DmaWordsBits'(DmaBurstBeats)) begin
      beats = DmaWordsBits'(DmaBurstBeats);
    end
    if ({{(PageWordBits + 1 - BeatBits) {1'b0}}, beats[BeatBits-1:0]} > page_words) begin
      beats = DmaWordsBits'(page_words);
    end
    if (bounds) begin
      beats = split_remaining;
    end
  end

  assign burst_valid_o = split_valid;
  assign burst_o.addr = split_addr;
  assign burst_o.beats = beats;
  assign burst_o.tag = split_tag;
  assign burst_o.last = bounds || beats == split_remaining;
  assign burst_o.bounds = bounds;
  assign burst_done = burst_valid_o && burst_ready_i && burst_o.last;
  assign load = cmd_valid_q && (!split_valid || burst_done);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid <= 1'b0;
      split_addr <= '0;
      split_end <= '0;
      split_remaining <= '0;
      split_tag <= '0;
      split_context <= '0;
      split_bounds <= 1'b0;
    end else if (load) begin
      split_valid <= 1'b1;
      split_addr <= cmd_q.addr;
      split_end <= cmd_end;
      split_remaining <= cmd_q.words;
      split_tag <= cmd_q.tag;
      split_context <= cmd_q.context_id;
      split_bounds <= !cmd_inside;
    end else if (burst_valid_o && burst_ready_i) begin
      split_valid <= !burst_o.last;
      split_addr <= split_addr + {{(AxiAddrBits - DmaWordsBits - 3) {1'b0}}, beats, 3'b000};
      split_remaining <= split_remaining - beats;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i && !cmd_ready_o
                   |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("dma command changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_o && !burst_o.bounds
                   |-> burst_o.beats >= 1 && burst_o.beats <= DmaWordsBits'(DmaBurstBeats))
  else $error("dma burst length out of range");
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_o && !burst_o.bounds
                   |-> {1'b0, burst_o.addr[11:0]} + {2'b00, burst_o.beats, 3'b000} <= 13'h1000)
  else $error("dma burst crosses a 4 KiB page");
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_o && !burst_o.bounds
                   |-> burst_o.addr >= window.base &&
                   {1'b0, burst_o.addr} + {{(AxiAddrBits - DmaWordsBits - 2) {1'b0}}, burst_o.beats, 3'b000}
                   <= {1'b0, window.limit})
  else $error("dma burst outside its window");

  // A failed command becomes one bounds burst that ends it
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && !cmd_inside |=>
                   burst_valid_o && burst_o.bounds && burst_o.last)
  else $error("dma failed command not stopped at its first burst");
  assert property (@(posedge clk_i) disable iff (!rst_ni) burst_valid_o && burst_o.bounds |-> burst_o.last)
  else $error("dma bounds burst does not end its command");
`endif

endmodule
