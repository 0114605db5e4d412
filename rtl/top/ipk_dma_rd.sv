// Read engine of the bus manager.
// Each burst takes one of eight slots, and the slot index is its AXI ID, so the
// interconnect may return bursts out of order. Beats land in the slot's 16-word row of a
// two-port buffer, and the buffer is drained in slot order, so every command's data leaves
// in order. Buffer space is held from address issue, so R is always accepted. Words that
// have left are scrubbed: drained rows are zeroed in cycles without an R beat, the RAM's
// read register is reloaded from a zero row, and an output entry is zeroed when taken.
module ipk_dma_rd
  import ipk_pkg::*;
#(
    parameter type burst_t   = dma_burst_t,
    parameter type rd_data_t = dma_rd_data_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       burst_valid_i,
    output logic                       burst_ready_o,
    input  burst_t                     burst_i,
    output logic                       data_valid_o,
    input  logic                       data_ready_i,
    output rd_data_t                   data_o,
    output logic                       m_axi_arvalid,
    input  logic                       m_axi_arready,
    output logic     [  AxiIdBits-1:0] m_axi_arid,
    output logic     [AxiAddrBits-1:0] m_axi_araddr,
    output logic     [            7:0] m_axi_arlen,
    output logic     [            2:0] m_axi_arsize,
    output logic     [            1:0] m_axi_arburst,
    output logic     [            3:0] m_axi_arcache,
    output logic     [            2:0] m_axi_arprot,
    input  logic                       m_axi_rvalid,
    output logic                       m_axi_rready,
    input  logic     [  AxiIdBits-1:0] m_axi_rid,
    input  logic     [AxiDataBits-1:0] m_axi_rdata,
    input  logic     [            1:0] m_axi_rresp,
    input  logic                       m_axi_rlast
);

  localparam int unsigned Slots = 8;
  localparam int unsigned SlotBits = $clog2(Slots);
  localparam int unsigned BeatBits = $clog2(DmaBurstBeats);
  localparam int unsigned CountBits = BeatBits + 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountBits = $clog2(OutDepth + 1);
  localparam int unsigned OutPtrBits = $clog2(OutDepth);
  localparam int unsigned BufferRows = Slots * DmaBurstBeats;
  localparam int unsigned BufferAddrBits = $clog2(BufferRows + 1);
  localparam int unsigned ZeroRow = BufferRows;

  typedef struct packed {
    axi_addr_t             addr;
    logic [CountBits-1:0]  beats;
    logic [DmaTagBits-1:0] tag;
    logic                  last;
    logic                  bounds;
  } slot_t;

  logic active;
  logic unused_rresp_low;

  assign unused_rresp_low = m_axi_rresp[0];
  slot_t slot_info[Slots];
  logic [CountBits-1:0] received[Slots];
  logic [Slots-1:0] errored;
  logic [SlotBits-1:0] alloc_ptr;
  logic [SlotBits-1:0] head_ptr;
  logic [SlotBits:0] used;

  // Slot allocation and address issue
  logic allocate;
  logic ar_free;

  assign ar_free = !m_axi_arvalid || m_axi_arready;
  assign burst_ready_o = active && used != (SlotBits + 1)'(Slots) && (burst_i.bounds || ar_free);
  assign allocate = burst_valid_i && burst_ready_o;

  assign m_axi_arsize = 3'd3;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0010;
  assign m_axi_arprot = 3'b000;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= 1'b0;
      m_axi_arvalid <= 1'b0;
      m_axi_arid <= '0;
      m_axi_araddr <= '0;
      m_axi_arlen <= '0;
    end else begin
      active <= 1'b1;
      if (ar_free) begin
        m_axi_arvalid <= allocate && !burst_i.bounds;
      end
      if (allocate && !burst_i.bounds) begin
        m_axi_arid   <= AxiIdBits'(alloc_ptr);
        m_axi_araddr <= burst_i.addr;
        m_axi_arlen  <= 8'(burst_i.beats - 1'b1);
      end
    end
  end

  // Beat intake
  logic beat;
  logic [SlotBits-1:0] beat_slot;

  assign m_axi_rready = active;
  assign beat = m_axi_rvalid && m_axi_rready;
  assign beat_slot = m_axi_rid[SlotBits-1:0];

  // Drain in slot order
  logic [BeatBits-1:0] drain_beat;
  slot_t head;
  logic [OutCountBits-1:0] out_count;
  logic pipe_valid;
  logic credit;
  logic drain;
  logic drain_final;
  logic command_error;
  axi_addr_t command_error_addr;
  axi_addr_t error_addr;

  // The first failing burst of a command names the error
  assign error_addr = command_error ? command_error_addr : head.addr;

  assign head = slot_info[head_ptr];
  assign credit = (OutCountBits + 1)'(out_count) + (OutCountBits + 1)'(pipe_valid) <
      (OutCountBits + 1)'(OutDepth);
  assign drain = used != '0 && credit && (head.bounds || {1'b0, drain_beat} < received[head_ptr]);
  assign drain_final = head.bounds || {1'b0, drain_beat} == head.beats - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_info[slot] <= '0;
        received[slot]  <= '0;
      end
      errored <= '0;
      alloc_ptr <= '0;
      head_ptr <= '0;
      used <= '0;
      drain_beat <= '0;
      command_error <= 1'b0;
      command_error_addr <= '0;
    end else begin
      if (allocate) begin
        slot_info[alloc_ptr] <= '{
            addr: burst_i.addr,
            beats: CountBits'(burst_i.beats),
            tag: burst_i.tag,
            last: burst_i.last,
            bounds: burst_i.bounds
        };
        received[alloc_ptr] <= '0;
        errored[alloc_ptr] <= 1'b0;
        alloc_ptr <= alloc_ptr + 1'b1;
      end

      if (beat) begin
        received[beat_slot] <= received[beat_slot] + 1'b1;
        if (m_axi_rresp[1]) begin
          errored[beat_slot] <= 1'b1;
        end
      end

      if (drain) begin
        if (drain_final) begin
          drain_beat <= '0;
          head_ptr   <= head_ptr + 1'b1;
        end else begin
          drain_beat <= drain_beat + 1'b1;
        end
        command_error <= (command_error || errored[head_ptr]) && !(drain_final && head.last);
        command_error_addr <= error_addr;
      end

      if (allocate && !(drain && drain_final)) begin
        used <= used + 1'b1;
      end else if (!allocate && drain && drain_final) begin
        used <= used - 1'b1;
      end
    end
  end

  // Scrub of drained rows. Rows from clear_ptr up to head_ptr have been drained and are zeroed
  // one word a cycle while the write port has no R beat. When allocation reaches the oldest of
  // them first, that row is given up, because its new burst overwrites it and the row is
  // scrubbed again after its next drain. Reset marks every row, as the RAM keeps its contents.
  logic [SlotBits-1:0] clear_ptr;
  logic [BeatBits-1:0] clear_word;
  logic [SlotBits:0] dirty;
  logic zero_row_written;
  logic give_up;
  logic clear_write;
  logic clear_row_done;

  assign give_up = allocate && dirty != '0 && used + dirty == (SlotBits + 1)'(Slots);
  assign clear_write = active && dirty != '0 && !beat && !give_up;
  assign clear_row_done = clear_write && clear_word == BeatBits'(DmaBurstBeats - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_ptr <= '0;
      clear_word <= '0;
      dirty <= (SlotBits + 1)'(Slots);
      zero_row_written <= 1'b0;
    end else begin
      zero_row_written <= 1'b1;
      if (give_up || clear_row_done) begin
        clear_ptr  <= clear_ptr + 1'b1;
        clear_word <= '0;
      end else if (clear_write) begin
        clear_word <= clear_word + 1'b1;
      end
      dirty <= dirty + (SlotBits + 1)'(drain && drain_final) -
          (SlotBits + 1)'(give_up || clear_row_done);
    end
  end

  // Beat buffer, one 16-word row per slot and one row that stays zero
  logic buffer_write;
  logic [BufferAddrBits-1:0] buffer_write_addr;
  word_t buffer_write_data;
  logic [BufferAddrBits-1:0] buffer_read_addr;
  logic buffer_read;
  logic zero_read;
  logic read_live;
  word_t buffer_rdata;

  always_comb begin
    buffer_write = 1'b1;
    buffer_write_addr = BufferAddrBits'({beat_slot, received[beat_slot][BeatBits-1:0]});
    buffer_write_data = m_axi_rdata;
    if (!zero_row_written) begin
      buffer_write_addr = BufferAddrBits'(ZeroRow);
      buffer_write_data = '0;
    end else if (!beat) begin
      buffer_write = clear_write;
      buffer_write_addr = BufferAddrBits'({clear_ptr, clear_word});
      buffer_write_data = '0;
    end
  end

  // The read register keeps the last word read, so the first cycle without a drain reads the
  // zero row into it
  assign buffer_read = drain && !head.bounds;
  assign zero_read = read_live && !buffer_read;
  assign buffer_read_addr = zero_read ? BufferAddrBits'(ZeroRow) :
      BufferAddrBits'({head_ptr, drain_beat});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_live <= 1'b0;
    end else begin
      read_live <= buffer_read;
    end
  end

  ipk_ram_2p #(
      .Depth(BufferRows + 1),
      .Width(WordBits)
  ) u_buffer (
      .clk_i         (clk_i),
      .write_enable_i(buffer_write),
      .write_addr_i  (buffer_write_addr),
      .write_data_i  (buffer_write_data),
      .read_enable_i (buffer_read || zero_read),
      .read_addr_i   (buffer_read_addr),
      .read_data_o   (buffer_rdata)
  );

  // Read pipeline
  rd_data_t pipe_data;
  rd_data_t out_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid <= 1'b0;
      pipe_data  <= '0;
    end else begin
      pipe_valid <= drain;
      if (drain) begin
        pipe_data.tag <= head.tag;
        pipe_data.last <= drain_final && head.last;
        pipe_data.error <= head.bounds || command_error || errored[head_ptr];
        pipe_data.bounds <= head.bounds;
        pipe_data.error_addr <= error_addr;
      end
    end
  end

  always_comb begin
    out_data = pipe_data;
    out_data.data = pipe_data.bounds ? '0 : buffer_rdata;
  end

  // Output queue. The credit check above keeps a push off a full queue, and an entry's data
  // is zeroed as it is taken.
  rd_data_t out_entry[OutDepth];
  logic [OutPtrBits-1:0] out_read_ptr;
  logic [OutPtrBits-1:0] out_write_ptr;
  logic out_pop;

  assign data_valid_o = out_count != '0;
  assign data_o = out_entry[out_read_ptr];
  assign out_pop = data_valid_o && data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < OutDepth; entry++) begin
        out_entry[entry] <= '0;
      end
      out_read_ptr <= '0;
      out_write_ptr <= '0;
      out_count <= '0;
    end else begin
      if (out_pop) begin
        out_entry[out_read_ptr].data <= '0;
        out_read_ptr <= out_read_ptr + 1'b1;
      end
      if (pipe_valid) begin
        out_entry[out_write_ptr] <= out_data;
        out_write_ptr <= out_write_ptr + 1'b1;
      end
      out_count <= out_count + OutCountBits'(pipe_valid) - OutCountBits'(out_pop);
    end
  end

`ifndef SYNTHESIS
  logic [SlotBits-1:0] beat_offset;

  assign beat_offset = beat_slot - head_ptr;

  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |->
                   m_axi_rid < AxiIdBits'(Slots) && (SlotBits + 1)'(beat_offset) < used &&
                   !slot_info[beat_slot].bounds && received[beat_slot] < slot_info[beat_slot].beats)
  else $error("dma read beat for a slot that is not outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |->
                   m_axi_rlast == (received[beat_slot] == slot_info[beat_slot].beats - 1'b1))
  else $error("dma rlast does not match the burst length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) used <= (SlotBits + 1)'(Slots))
  else $error("dma read slots overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid |-> out_count < OutCountBits'(OutDepth))
  else $error("dma read output queue overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_o && !data_ready_i |=>
                   data_valid_o && $stable(
      data_o
  ))
  else $error("dma read data changed while stalled");

  // Scrub bookkeeping: drained rows lie behind the head and never overlap rows in use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   {1'b0, used} + {1'b0, dirty} <= (SlotBits + 2)'(Slots) &&
                   SlotBits'(clear_ptr + dirty[SlotBits-1:0]) == head_ptr)
  else $error("dma read scrub rows overlap rows in use");
  assert property (@(posedge clk_i) disable iff (!rst_ni) buffer_write && !beat |-> !buffer_read ||
                   buffer_write_addr[BufferAddrBits-1:BeatBits] != {1'b0, head_ptr})
  else $error("dma read scrub writes the row being drained");
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |->
                   {1'b0, SlotBits'(beat_slot - clear_ptr)} >= dirty)
  else $error("dma read beat lands in a row waiting for its scrub");
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(zero_read) |-> buffer_rdata == '0)
  else $error("dma read zero row is not zero");

  // Output entries that hold no word hold zeros
  for (genvar entry = 0; entry < OutDepth; entry++) begin : g_out_checks
    logic [OutPtrBits-1:0] offset;
    assign offset = OutPtrBits'(entry) - out_read_ptr;
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     OutCountBits'(offset) >= out_count |-> out_entry[entry].data == '0)
    else $error("dma read output entry %0d keeps a word that was taken", entry);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid && !m_axi_arready
                   |=> m_axi_arvalid && $stable(
      {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot}
  ))
  else $error("dma AR changed while stalled");

  // Bursts on the bus per ID, as the subordinate sees them
  logic [ Slots-1:0] id_busy;
  logic [SlotBits:0] id_outstanding;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy <= '0;
      id_outstanding <= '0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        id_busy[m_axi_arid[SlotBits-1:0]] <= 1'b1;
      end
      if (beat && m_axi_rlast) begin
        id_busy[beat_slot] <= 1'b0;
      end
      if ((m_axi_arvalid && m_axi_arready) && !(beat && m_axi_rlast)) begin
        id_outstanding <= id_outstanding + 1'b1;
      end else if (!(m_axi_arvalid && m_axi_arready) && (beat && m_axi_rlast)) begin
        id_outstanding <= id_outstanding - 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid |->
                   m_axi_arid < AxiIdBits'(Slots) && !id_busy[m_axi_arid[SlotBits-1:0]])
  else $error("dma AR on an ID that is still outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   id_outstanding + (SlotBits + 1)'(m_axi_arvalid) <= (SlotBits + 1)'(Slots))
  else $error("dma more than eight reads outstanding");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_arvalid |->
                   m_axi_arlen < 8'(DmaBurstBeats) && m_axi_araddr[2:0] == 3'b000 &&
                   {1'b0, m_axi_araddr[11:0]} + 13'({m_axi_arlen[BeatBits-1:0] + 5'd1, 3'b000}) <= 13'h1000)
  else $error("dma AR burst is not a legal INCR burst within a page");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid |-> m_axi_rready)
  else $error("dma read beat not taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_rvalid |-> id_busy[m_axi_rid[SlotBits-1:0]])
  else $error("dma read beat on an ID with no burst");
`endif

endmodule
