// ALU curve set-up: moduli, chunk counts and squarer shift controls
module ipk_alu_setup
  import ipk_pkg::*;
#(
    parameter ipk_cfg_t Cfg = IpkCfg,
    parameter type cfg_t = cfg_wr_t,
    localparam int unsigned Bits = Cfg.max_words * WordBits
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    cfg_valid_i,
    input  cfg_t                    cfg_i,
    output logic                    busy_o,
    output logic                    configured_o,
    output logic         [Bits-1:0] mod_p_o,
    output logic         [Bits-1:0] mod_n_o,
    output chunk_index_t            chunks_p_o,
    output chunk_index_t            chunks_n_o,
    output chunk_index_t            chunks_min_o,
    output logic                    binary_o,
    output logic                    fast_binary_o,
    output logic         [Bits-1:0] low_mask_o,
    output degree_t                 shift_o      [4],
    output degree_t                 term_degree_o[4],
    output logic         [     3:0] term_enable_o
);

  localparam int unsigned Words = Cfg.max_words;
  localparam int unsigned WordIndexBits = $clog2(Words);

  curve_mode_t mode;
  logic decoding;

  // Set-up writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode <= '0;
      mod_p_o <= '0;
      mod_n_o <= '0;
    end else if (cfg_valid_i) begin
      unique case (cfg_i.sel)
        // Moduli are cleared with the mode, because a chunk of p or n is read whole and a
        // shorter curve would keep the top words of the previous one
        CfgMode: begin
          mode <= cfg_i.data[$bits(curve_mode_t)-1:0];
          mod_p_o <= '0;
          mod_n_o <= '0;
        end
        CfgModP: begin
          for (int w = 0; w < Words; w++) begin
            if (cfg_i.index[WordIndexBits-1:0] == WordIndexBits'(w)) begin
              mod_p_o[w*WordBits+:WordBits] <= cfg_i.data;
            end
          end
        end
        CfgModN: begin
          for (int w = 0; w < Words; w++) begin
            if (cfg_i.index[WordIndexBits-1:0] == WordIndexBits'(w)) begin
              mod_n_o[w*WordBits+:WordBits] <= cfg_i.data;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Decode one cycle after CfgStart
  function automatic chunk_index_t chunks_of(word_count_t words);
    return chunk_index_t'((words + word_count_t'(ChunkWords - 1)) >> $clog2(ChunkWords));
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoding <= 1'b0;
      configured_o <= 1'b0;
    end else if (cfg_valid_i) begin
      decoding <= (cfg_i.sel == CfgStart);
      if (cfg_i.sel != CfgSeed) begin
        configured_o <= 1'b0;
      end
    end else if (decoding) begin
      decoding <= 1'b0;
      configured_o <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunks_p_o <= '0;
      chunks_n_o <= '0;
      chunks_min_o <= '0;
      binary_o <= 1'b0;
      fast_binary_o <= 1'b0;
      low_mask_o <= '0;
      shift_o <= '{default: '0};
      term_degree_o <= '{default: '0};
      term_enable_o <= '0;
    end else if (decoding) begin
      chunks_p_o <= chunks_of(mode.words_p);
      chunks_n_o <= chunks_of(mode.words_n);
      chunks_min_o <= (mode.words_n < mode.words_p) ? chunks_of(
          mode.words_n
      ) : chunks_of(
          mode.words_p
      );
      binary_o <= (mode.field_mode != FieldPrime);
      fast_binary_o <= (mode.field_mode == FieldBinaryFast);
      for (int i = 0; i < Bits; i++) begin
        low_mask_o[i] <= (i < int'(mode.m));
      end

      // Terms 1, x^k1, x^k2 and x^k3 of the reduction polynomial
      shift_o[0] <= mode.m;
      shift_o[1] <= mode.m - mode.k1;
      shift_o[2] <= mode.m - mode.k2;
      shift_o[3] <= mode.m - mode.k3;
      term_degree_o[0] <= '0;
      term_degree_o[1] <= mode.k1;
      term_degree_o[2] <= mode.k2;
      term_degree_o[3] <= mode.k3;
      term_enable_o <= {1'b1, mode.pentanomial, mode.pentanomial, 1'b1};
    end
  end

  assign busy_o = decoding;

  // The curve form does not change the ALU
  logic unused_mode;

  assign unused_mode = mode.edwards;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_valid_i && (cfg_i.sel inside {CfgModP, CfgModN}) |-> cfg_i.index < word_count_t'(Words))
  else $error("modulus word index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decoding |-> mode.words_p >= 2 && mode.words_p <= word_count_t'(Words)
                   && mode.words_n >= 2 && mode.words_n <= word_count_t'(Words))
  else $error("word count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decoding && mode.field_mode == FieldBinaryFast |->
                   mode.m > mode.k3 && (mode.m - mode.k3) >= 64
                   && 3 * (int'(mode.m) - int'(mode.k3)) >= int'(mode.m) - 1
                   && int'(mode.m) <= int'(Bits))
  else $error("polynomial outside the squarer's fast-path rule");
`endif

endmodule
