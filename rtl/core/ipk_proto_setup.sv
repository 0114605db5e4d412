// Curve set-up of one core.
// We send the curve mode, p, n, the dummy-row seed and the start command over the set-up bus,
// then fill the curve constants of the register file and wait until the multiplier and the ALU
// have finished their own set-up. A ROM curve's constants are copied from the curve ROM one word
// a cycle. A loaded curve takes its mode from the staged header, which is checked here, and its
// constants from ipk_proto_derive. A binary table has no p, so 2^m goes out in its place, which
// gives the scalar register 2^m - 2 for the field inversion. A twisted Edwards table (FIELD 2)
// has the prime layout and runs as a prime curve with the Edwards bit of the mode set.
module ipk_proto_setup
  import ipk_pkg::*;
#(
    parameter type cfg_t   = ipk_pkg::cfg_wr_t,
    parameter type rf_wr_t = ipk_pkg::rf_wr_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                         start_i,
    input  logic                         abort_i,
    input  word_count_t                  words_p_i,
    input  word_count_t                  words_n_i,
    input  curve_mode_t                  mode_i,
    input  logic                         loaded_i,
    input  word_t                        header_i,
    input  word_t                        seed_i,
    output logic                         done_o,
    output logic                         mismatch_o,
    output logic                         invalid_o,
    output field_mode_e                  field_mode_o,
    output logic                         a_minus_3_o,
    output logic        [           2:0] compare_bound_o,
    output logic        [DegreeBits-1:0] bits_p_o,
    output logic        [DegreeBits-1:0] bits_n_o,
    output logic                         parity_error_o,

    // Staged table reads, data one cycle after the request
    output logic        ram_valid_o,
    output stage_addr_t ram_addr_o,
    input  word_t       ram_rdata_i,

    // Curve ROM and register file
    output curve_item_e rom_item_o,
    output word_count_t rom_word_o,
    input  word_t       rom_word_i,
    output logic        rf_wr_valid_o,
    output rf_wr_t      rf_wr_o,

    // Set-up bus
    output logic cfg_valid_o,
    output cfg_t cfg_o,
    input  logic mul_cfg_busy_i,
    input  logic alu_cfg_busy_i
);

  localparam int unsigned CountBits = 8;
  localparam int unsigned ConstItems = 8;
  localparam int unsigned MinFieldBits = 128;

  // Curve constants in the register file, as the microcode expects them. G is parked in z2
  // and s3 because the inversion inside RtVerifyScalars uses gx and gy for its window table.
  localparam rf_addr_t RegOneP = 5'd0;
  localparam rf_addr_t RegA = 5'd1;
  localparam rf_addr_t RegB = 5'd2;
  localparam rf_addr_t RegB3 = 5'd3;
  localparam rf_addr_t RegR2P = 5'd4;
  localparam rf_addr_t RegR2N = 5'd5;
  localparam rf_addr_t RegZ2 = 5'd11;
  localparam rf_addr_t RegS3 = 5'd31;

  typedef logic [CountBits-1:0] count_t;
  typedef logic [DegreeBits-1:0] bit_length_t;

  typedef enum logic [2:0] {
    SetupIdle,
    SetupConfig,
    SetupConst,
    SetupDerive,
    SetupWait
  } setup_state_e;

  typedef enum logic [2:0] {
    ConfigMode,
    ConfigP,
    ConfigN,
    ConfigSeed,
    ConfigStart
  } config_phase_e;

  // Set-up state, covered by one parity bit
  typedef struct packed {
    setup_state_e state;
    count_t       count;
    logic         done;
    logic         mismatch;
    logic         invalid;
    logic         a_minus_3;
    logic [2:0]   compare_bound;
    bit_length_t  bits_p;
    bit_length_t  bits_n;
  } setup_t;

  setup_t setup_q, setup_d;
  logic setup_parity_q;

  // Mode of a loaded curve from its header
  logic [3:0] header_field;
  logic header_penta;
  logic [2:0] header_reserved;
  word_count_t header_wp;
  word_count_t header_wn;
  logic [11:0] header_m;
  logic [11:0] header_k1;
  logic [11:0] header_k2;
  logic [11:0] header_k3;
  logic [11:0] header_span;
  logic header_fast;
  logic header_ok;
  curve_mode_t header_mode;

  assign header_field = header_i[3:0];
  assign header_penta = header_i[4];
  assign header_reserved = header_i[7:5];
  assign header_wp = header_i[11:8];
  assign header_wn = header_i[15:12];
  assign header_m = header_i[27:16];
  assign header_k1 = header_i[39:28];
  assign header_k2 = header_i[51:40];
  assign header_k3 = header_i[63:52];
  assign header_span = header_m - header_k3;
  assign header_fast = (header_span >= 12'd64) &&
      (14'(header_span) * 14'd3 >= 14'(header_m) - 14'd1);

  always_comb begin
    header_ok = (header_reserved == '0) && (header_wp >= 4'd2) && (32'(header_wp) <= MaxWords) &&
        (header_wn >= 4'd2) && (32'(header_wn) <= MaxWords) && (header_wp == words_p_i) &&
        (header_wn == words_n_i);
    if (header_field == 4'd0 || header_field == 4'd2) begin
      header_ok = header_ok && !header_penta && (header_i[63:16] == '0);
    end else if (header_field == 4'd1) begin
      header_ok = header_ok && (header_m >= 12'(MinFieldBits)) &&
          (32'(header_m) <= MaxWords * WordBits) &&
          (4'((header_m + 12'd63) >> 6) == header_wp) && (header_k3 < header_m) &&
          (header_k3 != '0);
      if (header_penta) begin
        header_ok = header_ok && (header_k2 < header_k3) && (header_k1 < header_k2) &&
            (header_k1 != '0);
      end else begin
        header_ok = header_ok && (header_k1 == '0) && (header_k2 == '0);
      end
      // Carry-less Montgomery needs x^m inside the field words
      if (!header_fast) begin
        header_ok = header_ok && (32'(header_m) < 32'(header_wp) * WordBits);
      end
    end else begin
      header_ok = 1'b0;
    end
  end

  // The units work mod n in at least wp words, so that x(R) of a curve with wp > wn can be
  // reduced mod n by Montgomery products. The staged table keeps wn.
  always_comb begin
    header_mode = '0;
    header_mode.words_p = header_wp;
    header_mode.words_n = (header_wp > header_wn) ? header_wp : header_wn;
    header_mode.edwards = header_field == 4'd2;
    if (header_field == 4'd1) begin
      header_mode.field_mode = header_fast ? FieldBinaryFast : FieldBinaryMont;
      header_mode.m = degree_t'(header_m);
      header_mode.k1 = degree_t'(header_k1);
      header_mode.k2 = degree_t'(header_k2);
      header_mode.k3 = degree_t'(header_k3);
      header_mode.pentanomial = header_penta;
    end
  end

  curve_mode_t mode;
  logic binary;

  assign mode   = loaded_i ? header_mode : mode_i;
  assign binary = (mode.field_mode != FieldPrime);

  // The derivation takes the mode from a register. The header's decode (a subtraction, a multiply
  // by three and a compare for the binary form) in series with the derivation's word step was the
  // longest path of the set-up. The header is written at least one cycle before the set-up starts
  // and holds until the job ends, so the register equals the decode from the set-up's first
  // cycle on, and a difference while a loaded set-up runs is reported as a parity error.
  curve_mode_t derive_mode_q;
  logic derive_mode_error_q;

  // Table geometry
  stage_addr_t address_p;
  stage_addr_t address_n;

  assign address_p = StageCurveAddr + stage_addr_t'(1);
  assign address_n = address_p +
      stage_addr_t'(words_p_i) * (binary ? stage_addr_t'(4) : stage_addr_t'(5));

  // Bit length of an element from its word count and top word
  function automatic bit_length_t element_bits(word_count_t words, word_t top);
    bit_length_t length;
    length = bit_length_t'({words - 1'b1, 6'd0});
    for (int unsigned i = 0; i < WordBits; i++) begin
      if (top[i]) begin
        length = bit_length_t'({words - 1'b1, 6'd0}) + bit_length_t'(i + 1);
      end
    end
    return length;
  endfunction

  // Bus sequence. Words of p and n are read one cycle before they go out, and count holds
  // {phase, word, read slot}.
  config_phase_e config_phase;
  word_count_t config_word;
  logic config_read;

  assign config_phase = config_phase_e'(setup_q.count[7:5]);
  assign config_word  = setup_q.count[4:1];
  assign config_read  = !setup_q.count[0];

  // Word of 2^m, sent in place of p on a binary curve
  word_t field_power;

  assign field_power = (config_word == word_count_t'(mode.m >> 6)) ?
      (word_t'(1) << mode.m[5:0]) : '0;

  // Derivation of a loaded curve's constants
  logic derive_start;
  logic derive_done;
  logic derive_invalid;
  logic derive_a_minus_3;
  logic [2:0] derive_compare_bound;
  logic derive_parity_error;
  logic derive_ram_valid;
  stage_addr_t derive_ram_addr;
  logic emit;
  rf_addr_t emit_register;
  word_count_t emit_word;
  word_t emit_data;

  assign derive_start = (setup_q.state == SetupConfig) && loaded_i &&
      (config_phase == ConfigStart) && !abort_i;

  ipk_proto_derive u_derive (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (derive_start),
      .abort_i        (abort_i),
      .mode_i         (derive_mode_q),
      .order_words_i  (words_n_i),
      .address_p_i    (address_p),
      .address_n_i    (address_n),
      .done_o         (derive_done),
      .invalid_o      (derive_invalid),
      .a_minus_3_o    (derive_a_minus_3),
      .compare_bound_o(derive_compare_bound),
      .parity_error_o (derive_parity_error),
      .ram_valid_o    (derive_ram_valid),
      .ram_addr_o     (derive_ram_addr),
      .ram_rdata_i    (ram_rdata_i),
      .wr_valid_o     (emit),
      .wr_register_o  (emit_register),
      .wr_word_o      (emit_word),
      .wr_data_o      (emit_data)
  );

  // Register file writes, from the ROM or from the engine
  curve_item_e const_item;
  rf_addr_t const_register;
  logic const_order;
  logic [2:0] const_index;
  word_count_t const_word;
  logic const_last;

  assign const_index = setup_q.count[6:4];
  assign const_word  = setup_q.count[3:0];

  always_comb begin
    const_order = 1'b0;
    unique case (const_index)
      3'd0: begin
        const_item = CurveItemOneP;
        const_register = RegOneP;
      end
      3'd1: begin
        const_item = CurveItemAMont;
        const_register = RegA;
      end
      3'd2: begin
        const_item = CurveItemBMont;
        const_register = RegB;
      end
      3'd3: begin
        const_item = CurveItemB3Mont;
        const_register = RegB3;
      end
      3'd4: begin
        const_item = CurveItemR2P;
        const_register = RegR2P;
      end
      3'd5: begin
        const_item = CurveItemR2N;
        const_register = RegR2N;
        const_order = 1'b1;
      end
      3'd6: begin
        const_item = CurveItemGxMont;
        const_register = RegZ2;
      end
      default: begin
        const_item = CurveItemGyMont;
        const_register = RegS3;
      end
    endcase
  end

  assign const_last = const_word == (const_order ? words_n_i : words_p_i) - 1'b1;

  rf_addr_t write_register;
  word_count_t write_word;
  word_t write_data;

  assign write_register = emit ? emit_register : const_register;
  assign write_word = emit ? emit_word : const_word;
  assign write_data = emit ? emit_data : rom_word_i;

  assign rf_wr_valid_o = (setup_q.state == SetupConst) || emit;
  assign rf_wr_o.addr = write_register;
  assign rf_wr_o.chunk = chunk_index_t'(write_word >> 2);
  assign rf_wr_o.word_enable = ChunkWords'(1) << write_word[1:0];
  assign rf_wr_o.data = {ChunkWords{write_data}};

  // While p and n of a ROM curve go out on the bus, the ROM answers with its own words of p
  // and n, and a staged table that differs from the ROM is reported, because the two must be
  // equal
  logic config_compare;

  assign config_compare = (setup_q.state == SetupConfig) && !config_read && !loaded_i &&
      ((config_phase == ConfigN) || (config_phase == ConfigP && !binary));
  assign rom_item_o = (setup_q.state == SetupConfig) ?
      ((config_phase == ConfigN) ? CurveItemN : CurveItemP) : const_item;
  assign rom_word_o = (setup_q.state == SetupConfig) ? config_word : const_word;

  // Bus and table reads
  always_comb begin
    cfg_valid_o = 1'b0;
    cfg_o = '0;
    ram_valid_o = 1'b0;
    ram_addr_o = '0;
    if (setup_q.state == SetupConfig) begin
      unique case (config_phase)
        ConfigMode: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgMode;
          cfg_o.data  = word_t'(mode);
        end
        ConfigP: begin
          cfg_valid_o = !config_read;
          cfg_o.sel   = CfgModP;
          cfg_o.index = config_word;
          cfg_o.data  = binary ? field_power : ram_rdata_i;
          ram_valid_o = config_read && !binary;
          ram_addr_o  = address_p + stage_addr_t'(config_word);
        end
        ConfigN: begin
          cfg_valid_o = !config_read;
          cfg_o.sel   = CfgModN;
          cfg_o.index = config_word;
          cfg_o.data  = (config_word < words_n_i) ? ram_rdata_i : '0;
          ram_valid_o = config_read && (config_word < words_n_i);
          ram_addr_o  = address_n + stage_addr_t'(config_word);
        end
        ConfigSeed: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgSeed;
          cfg_o.data  = seed_i;
        end
        default: begin
          cfg_valid_o = 1'b1;
          cfg_o.sel   = CfgStart;
        end
      endcase
    end else if (setup_q.state == SetupDerive) begin
      ram_valid_o = derive_ram_valid;
      ram_addr_o  = derive_ram_addr;
    end
  end

  // Sequence
  always_comb begin
    setup_d = setup_q;
    setup_d.done = 1'b0;

    if (abort_i) begin
      setup_d.state = SetupIdle;
    end else begin
      unique case (setup_q.state)
        SetupIdle: begin
          if (start_i) begin
            setup_d.count = '0;
            setup_d.mismatch = 1'b0;
            setup_d.invalid = 1'b0;
            setup_d.a_minus_3 = 1'b0;
            setup_d.compare_bound = '0;
            setup_d.state = SetupConfig;
            if (loaded_i && !header_ok) begin
              setup_d.invalid = 1'b1;
              setup_d.state   = SetupWait;
            end
          end
        end

        SetupConfig: begin
          setup_d.count = setup_q.count + 1'b1;
          if (config_compare && ram_rdata_i != rom_word_i) begin
            setup_d.mismatch = 1'b1;
          end
          unique case (config_phase)
            ConfigMode, ConfigSeed: begin
              setup_d.count = {3'(config_phase) + 3'd1, 5'd0};
            end
            ConfigP: begin
              if (!config_read && config_word == words_p_i - 1'b1) begin
                setup_d.bits_p = binary ? mode.m : element_bits(words_p_i, ram_rdata_i);
                setup_d.count  = {3'(ConfigN), 5'd0};
              end
            end
            ConfigN: begin
              if (!config_read && config_word == words_n_i - 1'b1) begin
                setup_d.bits_n = element_bits(words_n_i, ram_rdata_i);
              end
              if (!config_read && config_word == mode.words_n - 1'b1) begin
                setup_d.count = {3'(ConfigSeed), 5'd0};
              end
            end
            default: begin
              setup_d.state = loaded_i ? SetupDerive : SetupConst;
              setup_d.count = '0;
            end
          endcase
        end

        SetupConst: begin
          setup_d.count = setup_q.count + 1'b1;
          if (const_last) begin
            setup_d.count = {1'b0, const_index + 3'd1, 4'd0};
            if (const_index == 3'(ConstItems - 1)) begin
              setup_d.state = SetupWait;
              setup_d.count = '0;
            end
          end
        end

        SetupDerive: begin
          if (derive_done) begin
            setup_d.state = SetupWait;
            setup_d.invalid = derive_invalid;
            setup_d.a_minus_3 = derive_a_minus_3;
            setup_d.compare_bound = derive_compare_bound;
          end
        end

        // The units raise their busy in the cycle after CfgStart at the latest
        default: begin
          if (setup_q.count < count_t'(2)) begin
            setup_d.count = setup_q.count + 1'b1;
          end else if (!mul_cfg_busy_i && !alu_cfg_busy_i) begin
            setup_d.state = SetupIdle;
            setup_d.done  = 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
      setup_parity_q <= 1'b0;
    end else begin
      setup_q <= setup_d;
      setup_parity_q <= ^setup_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      derive_mode_q <= '0;
      derive_mode_error_q <= 1'b0;
    end else begin
      derive_mode_q <= mode;
      derive_mode_error_q <= loaded_i && (setup_q.state != SetupIdle) && (derive_mode_q != mode);
    end
  end

  assign done_o = setup_q.done;
  assign mismatch_o = setup_q.mismatch;
  assign invalid_o = setup_q.invalid;
  assign field_mode_o = mode.field_mode;
  assign a_minus_3_o = setup_q.a_minus_3;
  assign compare_bound_o = setup_q.compare_bound;
  assign bits_p_o = setup_q.bits_p;
  assign bits_n_o = setup_q.bits_n;
  assign parity_error_o = (^setup_q != setup_parity_q) || derive_parity_error || derive_mode_error_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> setup_q.state == SetupIdle)
  else $error("curve set-up started while running");
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i && !loaded_i |->
                   words_p_i >= 4'd2 && words_n_i >= 4'd2 && 32'(words_p_i) <= MaxWords &&
                   32'(words_n_i) <= MaxWords)
  else $error("curve set-up with word counts out of range");
`endif

endmodule
