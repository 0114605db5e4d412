// Multiplier model: fixed latency and issue spacing per curve, products from the DPI model
module tb_seq_mul
  import ipk_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  int       latency_i,
    input  int       spacing_i,
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  mul_req_t req_i,
    output logic     rsp_valid_o,
    output mul_rsp_t rsp_o
);

  import "DPI-C" function void tb_mul(
    input int mod_sel,
    input bit [767:0] a,
    input bit [767:0] b,
    output bit [767:0] out
  );

  typedef struct {
    longint     due;
    rf_addr_t   dst;
    int         chunks;
    bit [767:0] data;
  } result_t;

  longint cycle;
  longint last_start;
  bit in_product;
  bit [767:0] a_acc;
  bit [767:0] b_acc;
  result_t results[$];
  int beat;

  assign req_ready_o = in_product || (cycle - last_start >= longint'(spacing_i));

  always_comb begin
    rsp_valid_o = 1'b0;
    rsp_o = '0;
    if (results.size() > 0 && results[0].due <= cycle) begin
      rsp_valid_o = 1'b1;
      rsp_o.dst   = results[0].dst;
      rsp_o.chunk = chunk_index_t'(beat);
      rsp_o.last  = (beat == results[0].chunks - 1);
      rsp_o.data  = results[0].data[beat*ChunkBits+:ChunkBits];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      last_start <= -1000;
      in_product <= 1'b0;
      beat <= 0;
      results.delete();
    end else begin
      cycle <= cycle + 1;
      if (rsp_valid_o) begin
        if (rsp_o.last) begin
          void'(results.pop_front());
          beat <= 0;
        end else begin
          beat <= beat + 1;
        end
      end
      if (req_valid_i && req_ready_o) begin
        if (req_i.chunk == '0) begin
          last_start <= cycle;
        end
        a_acc[req_i.chunk*ChunkBits+:ChunkBits] = req_i.a;
        b_acc[req_i.chunk*ChunkBits+:ChunkBits] = req_i.b;
        in_product <= !req_i.last;
        if (req_i.last) begin
          result_t entry;
          bit [767:0] upper_a;
          bit [767:0] upper_b;
          upper_a = a_acc;
          upper_b = b_acc;
          for (int c = int'(req_i.chunk) + 1; c < 3; c++) begin
            upper_a[c*ChunkBits+:ChunkBits] = '0;
            upper_b[c*ChunkBits+:ChunkBits] = '0;
          end
          tb_mul(int'(req_i.mod_sel), upper_a, upper_b, entry.data);
          entry.due = cycle + longint'(latency_i);
          entry.dst = req_i.dst;
          entry.chunks = int'(req_i.chunk) + 1;
          results.push_back(entry);
        end
      end
    end
  end

endmodule
