// Write engine of the bus manager.
// Addresses issue as soon as a burst is split, up to eight bursts waiting for their
// response. All writes use one AXI ID, so responses come back in burst order and a small
// queue of burst records is enough to find each command's last response.
module ipk_dma_wr
  import ipk_pkg::*;
#(
    parameter type burst_t   = dma_burst_t,
    parameter type wr_data_t = dma_wr_data_t,
    parameter type wr_rsp_t  = dma_wr_rsp_t
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         burst_valid_i,
    output logic                         burst_ready_o,
    input  burst_t                       burst_i,
    input  logic                         data_valid_i,
    output logic                         data_ready_o,
    input  wr_data_t                     data_i,
    output logic                         rsp_valid_o,
    input  logic                         rsp_ready_i,
    output wr_rsp_t                      rsp_o,
    output logic                         m_axi_awvalid,
    input  logic                         m_axi_awready,
    output logic     [    AxiIdBits-1:0] m_axi_awid,
    output logic     [  AxiAddrBits-1:0] m_axi_awaddr,
    output logic     [              7:0] m_axi_awlen,
    output logic     [              2:0] m_axi_awsize,
    output logic     [              1:0] m_axi_awburst,
    output logic     [              3:0] m_axi_awcache,
    output logic     [              2:0] m_axi_awprot,
    output logic                         m_axi_wvalid,
    input  logic                         m_axi_wready,
    output logic     [  AxiDataBits-1:0] m_axi_wdata,
    output logic     [AxiDataBits/8-1:0] m_axi_wstrb,
    output logic                         m_axi_wlast,
    input  logic                         m_axi_bvalid,
    output logic                         m_axi_bready,
    input  logic     [    AxiIdBits-1:0] m_axi_bid,
    input  logic     [              1:0] m_axi_bresp
);

  localparam int unsigned Outstanding = 8;
  localparam int unsigned WriteBufferBeats = 2 * DmaBurstBeats;
  localparam int unsigned BurstCountBits = $clog2(WriteBufferBeats + 1);

  typedef struct packed {
    logic [DmaWordsBits-1:0] beats;
    logic                    discard;
    logic                    last;
  } route_t;

  typedef struct packed {
    axi_addr_t             addr;
    logic [DmaTagBits-1:0] tag;
    logic                  last;
    logic                  bounds;
  } track_t;

  typedef struct packed {
    word_t data;
    logic  last;
  } beat_t;

  logic active;
  logic [$clog2(Outstanding+1)-1:0] unused_route_count;
  logic [$clog2(Outstanding+1)-1:0] unused_track_count;
  logic [$clog2(WriteBufferBeats+1)-1:0] unused_wdata_count;
  logic [1:0] unused_rsp_count;
  logic unused_bresp_low;

  assign unused_bresp_low = m_axi_bresp[0];

  // Burst intake
  logic aw_free;
  logic route_ready;
  logic track_ready;
  logic accept;

  assign aw_free = !m_axi_awvalid || m_axi_awready;
  assign burst_ready_o = active && route_ready && track_ready && (burst_i.bounds || aw_free);
  assign accept = burst_valid_i && burst_ready_o;

  assign m_axi_awid = '0;
  assign m_axi_awsize = 3'd3;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0010;
  assign m_axi_awprot = 3'b000;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active <= 1'b0;
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr <= '0;
      m_axi_awlen <= '0;
    end else begin
      active <= 1'b1;
      if (aw_free) begin
        m_axi_awvalid <= accept && !burst_i.bounds;
      end
      if (accept && !burst_i.bounds) begin
        m_axi_awaddr <= burst_i.addr;
        m_axi_awlen  <= 8'(burst_i.beats - 1'b1);
      end
    end
  end

  // Data routing per burst
  route_t route_in;
  route_t route;
  logic route_valid;
  logic route_pop;
  logic [DmaWordsBits-1:0] route_beat;
  logic route_final;
  logic beat_ready;
  logic take;

  assign route_in = '{beats: burst_i.beats, discard: burst_i.bounds, last: burst_i.last};

  ipk_fifo #(
      .entry_t(route_t),
      .Depth  (Outstanding)
  ) u_route (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(accept),
      .push_ready_o(route_ready),
      .push_data_i (route_in),
      .pop_valid_o (route_valid),
      .pop_ready_i (route_pop),
      .pop_data_o  (route),
      .count_o     (unused_route_count)
  );

  // A rejected command's data is taken and dropped, so the client streams every command alike
  assign route_final = route_beat == route.beats - 1'b1;
  assign data_ready_o = route_valid && route.beats != '0 && (route.discard || beat_ready);
  assign take = data_valid_i && data_ready_o;
  assign route_pop = route_valid && (route.beats == '0 || (take && route_final));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_beat <= '0;
    end else if (take) begin
      route_beat <= route_final ? '0 : route_beat + 1'b1;
    end
  end

  beat_t beat_in;
  beat_t beat_out;

  assign beat_in = '{data: data_i.data, last: route_final};

  // A burst starts on W only once all its beats are buffered, so WVALID never drops inside
  // a burst however the client paces its data
  logic beat_pushed;
  logic beat_valid;
  logic beat_sent;
  logic in_burst;
  logic [BurstCountBits-1:0] full_bursts;

  assign beat_pushed = take && !route.discard;
  assign beat_sent = m_axi_wvalid && m_axi_wready;
  assign m_axi_wvalid = beat_valid && (in_burst || full_bursts != '0);

  ipk_fifo #(
      .entry_t(beat_t),
      .Depth  (WriteBufferBeats)
  ) u_wdata (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(beat_pushed),
      .push_ready_o(beat_ready),
      .push_data_i (beat_in),
      .pop_valid_o (beat_valid),
      .pop_ready_i (beat_sent),
      .pop_data_o  (beat_out),
      .count_o     (unused_wdata_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_burst <= 1'b0;
      full_bursts <= '0;
    end else begin
      if (beat_sent) begin
        in_burst <= !beat_out.last;
      end
      if ((beat_pushed && route_final) && !(beat_sent && beat_out.last)) begin
        full_bursts <= full_bursts + 1'b1;
      end else if (!(beat_pushed && route_final) && (beat_sent && beat_out.last)) begin
        full_bursts <= full_bursts - 1'b1;
      end
    end
  end

  assign m_axi_wdata = beat_out.data;
  assign m_axi_wlast = beat_out.last;
  assign m_axi_wstrb = '1;

  // Response tracking in burst order
  track_t track_in;
  track_t track;
  logic track_valid;
  logic track_pop;
  logic response;
  logic error_seen;
  axi_addr_t error_addr;
  logic rsp_push;
  logic rsp_ready;
  wr_rsp_t rsp_in;

  assign track_in = '{
          addr: burst_i.addr,
          tag: burst_i.tag,
          last: burst_i.last,
          bounds: burst_i.bounds
      };

  ipk_fifo #(
      .entry_t(track_t),
      .Depth  (Outstanding)
  ) u_track (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(accept),
      .push_ready_o(track_ready),
      .push_data_i (track_in),
      .pop_valid_o (track_valid),
      .pop_ready_i (track_pop),
      .pop_data_o  (track),
      .count_o     (unused_track_count)
  );

  assign m_axi_bready = active && track_valid && !track.bounds && (!track.last || rsp_ready);
  assign response = m_axi_bvalid && m_axi_bready;
  assign track_pop = response || (track_valid && track.bounds && rsp_ready);
  assign rsp_push = (response && track.last) || (track_valid && track.bounds && rsp_ready);

  always_comb begin
    rsp_in = '0;
    rsp_in.tag = track.tag;
    rsp_in.bounds = track.bounds;
    rsp_in.error = track.bounds || error_seen || m_axi_bresp[1];
    rsp_in.error_addr = error_seen ? error_addr : track.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_seen <= 1'b0;
      error_addr <= '0;
    end else if (response) begin
      error_seen <= (error_seen || m_axi_bresp[1]) && !track.last;
      if (!error_seen) begin
        error_addr <= track.addr;
      end
    end else if (track_pop) begin
      error_seen <= 1'b0;
    end
  end

  ipk_fifo #(
      .entry_t(wr_rsp_t),
      .Depth  (2)
  ) u_rsp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .push_valid_i(rsp_push),
      .push_ready_o(rsp_ready),
      .push_data_i (rsp_in),
      .pop_valid_o (rsp_valid_o),
      .pop_ready_i (rsp_ready_i),
      .pop_data_o  (rsp_o),
      .count_o     (unused_rsp_count)
  );

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   m_axi_wvalid && m_axi_wready && !m_axi_wlast |=> m_axi_wvalid)
  else $error("dma WVALID dropped inside a burst");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid && m_axi_bready |-> m_axi_bid == '0)
  else $error("dma write response with an unknown ID");
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && !route.discard
                   |-> data_i.last == (route_final && route.last))
  else $error("dma write data last does not match the command length");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid && !m_axi_awready
                   |=> m_axi_awvalid && $stable(
      {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot}
  ))
  else $error("dma AW changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid && !m_axi_wready
                   |=> m_axi_wvalid && $stable(
      {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
  ))
  else $error("dma W changed while stalled");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_awvalid |->
                   m_axi_awlen < 8'(DmaBurstBeats) && m_axi_awaddr[2:0] == 3'b000 &&
                   {1'b0, m_axi_awaddr[11:0]} + 13'({m_axi_awlen[3:0] + 5'd1, 3'b000}) <= 13'h1000)
  else $error("dma AW burst is not a legal INCR burst within a page");

  // A bounds burst puts nothing on AW, and its data never reaches W
  logic aw_stalled;
  logic aw_new;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stalled <= 1'b0;
    end else begin
      aw_stalled <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign aw_new = m_axi_awvalid && !aw_stalled;

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && burst_i.bounds |=> !aw_new)
  else $error("dma AW for a bounds burst");
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept && !burst_i.bounds |=>
                   aw_new && m_axi_awaddr == $past(
      burst_i.addr
  ) && m_axi_awlen == 8'($past(
      burst_i.beats
  ) - 1'b1))
  else $error("dma AW does not match its burst");

  // Every W beat belongs to an address already presented, with AWLEN + 1 beats a burst
  localparam int unsigned LengthDepth = 16;
  localparam int unsigned LengthBits = $clog2(LengthDepth);

  logic [3:0] aw_length[LengthDepth];
  logic [LengthBits:0] aw_presented;
  logic [LengthBits:0] w_bursts;
  logic [3:0] w_beat;
  logic [LengthBits:0] aw_taken;
  logic [LengthBits:0] b_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_presented <= '0;
      w_bursts <= '0;
      w_beat <= '0;
      aw_taken <= '0;
      b_taken <= '0;
      for (int entry = 0; entry < LengthDepth; entry++) begin
        aw_length[entry] <= '0;
      end
    end else begin
      if (aw_new) begin
        aw_length[aw_presented[LengthBits-1:0]] <= m_axi_awlen[3:0];
        aw_presented <= aw_presented + 1'b1;
      end
      if (beat_sent) begin
        w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
        if (m_axi_wlast) begin
          w_bursts <= w_bursts + 1'b1;
        end
      end
      if (m_axi_awvalid && m_axi_awready) begin
        aw_taken <= aw_taken + 1'b1;
      end
      if (m_axi_bvalid && m_axi_bready) begin
        b_taken <= b_taken + 1'b1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_wvalid |->
                   w_bursts != aw_presented && m_axi_wlast == (w_beat == aw_length[w_bursts[LengthBits-1:0]]))
  else $error("dma W beat without its address, or WLAST off the AWLEN beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni) (LengthBits + 1)'(aw_presented - w_bursts) <=
                   (LengthBits + 1)'(Outstanding + 1))
  else $error("dma write length record overflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni) m_axi_bvalid |-> aw_taken != b_taken && w_bursts != b_taken)
  else $error("dma write response before its address and last beat");
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_valid_i && !data_ready_o
                   |=> data_valid_i && $stable(
      data_i
  ))
  else $error("dma write data changed while stalled");
`endif

endmodule
