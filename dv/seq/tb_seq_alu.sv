// ALU model: one chunk a cycle, results one cycle after the last chunk, a fixed stall pattern
module tb_seq_alu
  import ipk_pkg::*;
(
    input  logic       clk_i,
    input  logic       rst_ni,
    input  longint     call_cycle_i,
    input  logic       req_valid_i,
    output logic       req_ready_o,
    input  alu_req_t   req_i,
    output logic       rsp_valid_o,
    output alu_rsp_t   rsp_o,
    output logic       flags_valid_o,
    output alu_flags_t flags_o
);

  import "DPI-C" function void tb_alu(
    input int op,
    input int mod_sel,
    input int select,
    input bit [767:0] a,
    input bit [767:0] b,
    output bit [767:0] out,
    output bit [767:0] out2
  );

  typedef struct {
    rf_addr_t dst;
    chunk_index_t chunk;
    logic last;
    chunk_t data;
  } beat_t;

  bit [767:0] a_acc;
  bit [767:0] b_acc;
  beat_t beats[$];

  // Stalls follow the cycle count of the call, so two runs of a routine see the same pattern
  assign req_ready_o = (call_cycle_i % 7) != 3;

  always_comb begin
    rsp_valid_o = 1'b0;
    rsp_o = '0;
    if (beats.size() > 0) begin
      rsp_valid_o = 1'b1;
      rsp_o.dst   = beats[0].dst;
      rsp_o.chunk = beats[0].chunk;
      rsp_o.last  = beats[0].last;
      rsp_o.data  = beats[0].data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beats.delete();
      flags_valid_o <= 1'b0;
      flags_o <= '0;
    end else begin
      flags_valid_o <= 1'b0;
      if (rsp_valid_o) begin
        void'(beats.pop_front());
      end
      if (req_valid_i && req_ready_o) begin
        a_acc[req_i.chunk*ChunkBits+:ChunkBits] = req_i.a;
        b_acc[req_i.chunk*ChunkBits+:ChunkBits] = req_i.b;
        if (req_i.last) begin
          bit [767:0] out;
          bit [767:0] out2;
          int chunks;
          chunks = int'(req_i.chunk) + 1;
          for (int c = chunks; c < 3; c++) begin
            a_acc[c*ChunkBits+:ChunkBits] = '0;
            b_acc[c*ChunkBits+:ChunkBits] = '0;
          end
          tb_alu(int'(req_i.op), int'(req_i.mod_sel), int'(req_i.share0 ^ req_i.share1), a_acc,
                 b_acc, out, out2);
          if (req_i.op == AluCmp) begin
            flags_valid_o <= 1'b1;
            flags_o <= alu_flags_t'(out[2:0]);
          end else begin
            for (int c = 0; c < chunks; c++) begin
              beats.push_back('{req_i.dst, chunk_index_t'(c), c == chunks - 1,
                              out[c*ChunkBits+:ChunkBits]});
            end
          end
          if (req_i.op == AluSwap) begin
            for (int c = 0; c < chunks; c++) begin
              beats.push_back('{req_i.dst2, chunk_index_t'(c), c == chunks - 1,
                              out2[c*ChunkBits+:ChunkBits]});
            end
          end
        end
      end
    end
  end

endmodule
